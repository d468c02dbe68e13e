// Recovery-policy model imports

  import "DPI-C" function void tkn_rec_reset(input int has_soft, input int has_rlt);
  import "DPI-C" function void tkn_rec_time(input longint cycle);
  import "DPI-C" function void tkn_rec_stamp(input longint stamp);
  import "DPI-C" function int tkn_rec_job(input int job, input int die, input int row,
                                          input int ptype, input int mask, input int policy,
                                          input int lut);
  import "DPI-C" function int tkn_rec_request(input int job, input int tag, input int sense,
                                              input int mask, input longint offsets,
                                              input longint valid_since);
  import "DPI-C" function int tkn_rec_next(input int job, output int sense, output int mask,
                                           output longint offsets);
  import "DPI-C" function int tkn_rec_soft_pair(input int job);
  import "DPI-C" function int tkn_rec_soft_cw(input int job);
  import "DPI-C" function void tkn_rec_hard_outcome(input int job, input int tag, input int cw,
                                                    input int info[8]);
  import "DPI-C" function void tkn_rec_soft_delivered(input int job, input int tag, input int cw);
  import "DPI-C" function int tkn_rec_response(input int job, input int tag, input int fail);
  import "DPI-C" function void tkn_rec_soft_result(input int job, input int cw, input int ok,
                                                   input int crc_ok, input int iters,
                                                   input int corr);
  import "DPI-C" function int tkn_rec_record(input int job, input int cw, inout int fields[12]);
  import "DPI-C" function void tkn_rec_published(input int job, input int cw);
  import "DPI-C" function void tkn_rec_keep(input int job, input int cw, input int status,
                                            input int reads, input int code);
  import "DPI-C" function int tkn_rec_in_recovery(input int job);
  import "DPI-C" function int tkn_rec_in_context(input int job);
  import "DPI-C" function string tkn_rec_message();
  import "DPI-C" function void tkn_rec_rlt_flush(input int die);
  import "DPI-C" function void tkn_rec_rlt_age();
  import "DPI-C" function void tkn_rec_rlt_period(input int period);
  import "DPI-C" function void tkn_rec_retry_commit();
  import "DPI-C" function void tkn_rec_retry_taken(input longint lo, input longint hi);
  import "DPI-C" function int tkn_rec_commit_bound();
  import "DPI-C" function void tkn_rec_rlt_met(input int die, input int row);
  import "DPI-C" function int tkn_rec_rlt_state(input int die, input int row);
  import "DPI-C" function longint tkn_rec_learned(input int die);
  import "DPI-C" function longint tkn_rec_learned_full(input int die);
  import "DPI-C" function int tkn_rec_learned_sure(input int die);
  import "DPI-C" function void tkn_rec_descramble(input shortint unsigned words[1160],
                                                  input int row, input int cw,
                                                  output bit [127:0] cols[145]);
  import "DPI-C" function void tkn_rec_soft_read(input shortint unsigned words[1160],
                                                 input int row, input int cw, input int pair);
  import "DPI-C" function void tkn_rec_soft_decode(input int unsigned table_word,
                                                   output int result[21],
                                                   output byte unsigned sector[2080],
                                                   output longint unsigned spill[870]);

  localparam int REC_F_STATUS = 0;
  localparam int REC_F_FLAGS = 1;
  localparam int REC_F_DECODER = 2;
  localparam int REC_F_CORR = 3;
  localparam int REC_F_ITERS = 4;
  localparam int REC_F_READS = 5;
  localparam int REC_F_CODE = 6;
  localparam int REC_F_OFF_LO = 7;
  localparam int REC_F_OFF_HI = 8;
  localparam int REC_F_WRITTEN = 9;
  localparam int REC_F_SOFT = 10;
  localparam int REC_RSP_DECODE = 'h100;

  // Clock period of the testbench, for the stamp of the cycle a request was first offered
  localparam longint REC_EDGE_PS = 12500;

  // Time of the current clock edge in picoseconds, the same in every process
  function automatic longint rec_stamp_now();
    return longint'($realtime * 1000.0);
  endfunction

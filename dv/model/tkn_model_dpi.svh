// Takin-ECC reference model imports

`ifndef TKN_MODEL_DPI_SVH
`define TKN_MODEL_DPI_SVH

// Setup and register mirror
import "DPI-C" function int tkn_model_init(input string code_vh_path);
import "DPI-C" function void tkn_model_set_reg(input int addr, input int value);
import "DPI-C" function int tkn_model_get_reg(input int addr);

// Sector, codeword and channel
import "DPI-C" function void tkn_model_make_sector(input int unsigned seed,
                                                   output byte unsigned sector[2080]);
import "DPI-C" function void tkn_model_encode(input byte unsigned sector[2080],
                                              input int row,
                                              input int cw,
                                              output shortint unsigned words[1160]);
import "DPI-C" function int tkn_model_bsc(input int unsigned seed,
                                          input real rber,
                                          inout shortint unsigned words[1160]);
import "DPI-C" function int tkn_model_crc32(input byte unsigned data[],
                                            input int len);
import "DPI-C" function int unsigned tkn_model_scrambler_word(input int row,
                                                              input int cw,
                                                              input int index);

// Hard decoding
import "DPI-C" function int tkn_model_read_outcome(input shortint unsigned words[1160],
                                                   input int row,
                                                   input int cw,
                                                   output byte unsigned sector[2080],
                                                   output int info[8]);
import "DPI-C" function int tkn_model_bf_blocks(input bit [127:0] rx[145],
                                                output bit [127:0] dec[145],
                                                output int info[8]);
import "DPI-C" function int tkn_model_syndrome_weight(input bit [127:0] cw[145]);

// Completion prediction
import "DPI-C" function int tkn_model_predict_first(input shortint unsigned words[1160],
                                                    input int row,
                                                    input int cw,
                                                    input int policy,
                                                    input int reads,
                                                    input int flags,
                                                    output longint unsigned record[2]);
import "DPI-C" function int tkn_model_desc_check(input longint unsigned desc[4],
                                                 input int addr_w);

// Layered min-sum
import "DPI-C" function int tkn_model_lms_decode(input byte llr[18560],
                                                 output bit [127:0] dec[145],
                                                 output int info[8]);
import "DPI-C" function void tkn_model_lms_app(output byte app[18560]);
import "DPI-C" function int tkn_model_lms_check_pass();

// Soft-information builder
import "DPI-C" function void tkn_model_sfb_start();
import "DPI-C" function void tkn_model_sfb_read(input int pair,
                                               input bit [127:0] cols[145],
                                               input int good);
import "DPI-C" function void tkn_model_sfb_bins(output byte bin_values[18560]);
import "DPI-C" function void tkn_model_sfb_llr(input int unsigned table_word,
                                              output byte llr[18560]);
import "DPI-C" function int tkn_model_sfb_stats(input bit [127:0] dec[145],
                                               output int bits[8],
                                               output int flips[8]);
import "DPI-C" function void tkn_model_sfb_spill(output longint unsigned beats[870]);

// TLC cell model
import "DPI-C" function void tkn_model_tlc_config(input real retention,
                                                  input real dose,
                                                  input int unsigned seed);
import "DPI-C" function void tkn_model_tlc_reset();
import "DPI-C" function void tkn_model_tlc_program(input int die,
                                                   input int row,
                                                   input int ptype,
                                                   input shortint unsigned words[9280]);
import "DPI-C" function void tkn_model_tlc_fill_row(input int die,
                                                    input int row,
                                                    input int unsigned seed);
import "DPI-C" function int tkn_model_tlc_read(input int die,
                                               input int row,
                                               input int ptype,
                                               input byte offsets[7],
                                               input int cw,
                                               output shortint unsigned words[1160]);
import "DPI-C" function real tkn_model_tlc_rber(input int die,
                                                input int row,
                                                input int ptype,
                                                input byte offsets[7]);
import "DPI-C" function real tkn_model_tlc_expected_rber(input int ptype,
                                                         input byte offsets[7]);
import "DPI-C" function int tkn_model_tlc_set_rber(input real target);
import "DPI-C" function real tkn_model_tlc_retention();

`endif

// Soft-path tests at the check-row edges

  import "DPI-C" function int tkn_tb_edge_case(input int kind, input int unsigned seed,
                                               input int unsigned table_word, input int min_iters,
                                               input int max_iters, input int planted_limit,
                                               input int screen, output byte unsigned bin_values[18560], output int info[16]);

  class tb_edge_case;
    int kind;
    int unsigned seed;
    byte unsigned bin_values[CW_BITS];
    int info[16];
  endclass

  class tb_soft_edge_tests extends tb_hold_tests;

    // Codeword kinds of the case builder
    localparam int EDGE_FIRST = 0;
    localparam int EDGE_LAST = 1;
    localparam int EDGE_TIE = 2;
    localparam int EDGE_MIXED = 3;
    localparam int EDGE_CLEAN = 4;

    // Fields of a case's info
    localparam int EI_SUCCESS = 0;
    localparam int EI_ITERS = 1;
    localparam int EI_ERRORS = 4;
    localparam int EI_PLANTED = 5;
    localparam int EI_AT_FIRST = 6;
    localparam int EI_AT_LAST = 7;
    localparam int EI_TIES = 8;
    localparam int EI_SIGMA_PM = 9;
    localparam int EI_REPLICA = 11;
    localparam int EI_CORRECTED = 12;
    localparam int EI_SLIPS = 13;

    // Magnitudes 1, 3, 5 and 11 for levels 0 to 3, so that a magnitude-1
    // minimum and a second minimum of 3 or more scale to different messages
    localparam bit [31:0] EDGE_TABLE = 32'hFCB9_7431;
    localparam int EDGE_LUT = 3;

    // Iteration bound of the specification
    localparam int ITER_CYCLES_MAX = 700;

    string kind_names[5] = '{"minimum at edge 0", "minimum at the last edge",
                             "tie of edge 0 and the last edge", "mixed row ends", "error-free"};

    // Decodes timed at the ports: cycles from the last spill beat to the decoder's end
    bit watch_run;
    int timed_decodes;
    int worst_per_iteration;
    int iteration_misses;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    task load_edge_table();
      reg_write("TKN_LLR", EDGE_TABLE, EDGE_LUT);
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
      reg_expect("TKN_LLR_ACT", EDGE_TABLE, EDGE_LUT);
    endtask

    // Search a case with the model; every case is built before any read
    // streams, because the search uses the model's bin merger. A screened
    // case is kept only if each one-edge slip at the row ends that its kind
    // aims at changes the decisions or the iteration count.
    function tb_edge_case edge_case(int kind, int min_iters, int max_iters, bit screen = 1,
                                    int planted_limit = 160);
      tb_edge_case found = new;
      found.kind = kind;
      for (int attempt = 0; attempt < 8; attempt++) begin
        byte unsigned bin_values[CW_BITS];
        int info[16];
        found.seed = env.rng.next();
        if (tkn_tb_edge_case(kind, found.seed, EDGE_TABLE, min_iters, max_iters, planted_limit, screen,
                             bin_values, info) == 0)
          continue;
        found.bin_values = bin_values;
        found.info = info;
        tb_info($sformatf("%s case, sector seed %0d: sigma %0.3f, %0d errors, %0d checks planted; model decodes in %0d iterations with %0d corrected; checks read with the minimum alone at edge 0 %0d, at the last edge %0d, tied at both ends %0d; slips that change the outcome 0x%02h",
                          kind_names[kind], found.seed, real'(info[EI_SIGMA_PM]) / 1000.0, info[EI_ERRORS],
                          info[EI_PLANTED], info[EI_ITERS], info[EI_CORRECTED], info[EI_AT_FIRST],
                          info[EI_AT_LAST], info[EI_TIES], info[EI_SLIPS]));
        if (info[EI_REPLICA] == 0)
          tb_error($sformatf("%s case: the check-position count does not end on the model's APP values",
                             kind_names[kind]));
        return found;
      end
      tb_error($sformatf("no %s case decoding in %0d to %0d iterations", kind_names[kind], min_iters, max_iters));
      return null;
    endfunction

    // Put a case on codeword index of a soft3 image page: the centre read
    // carries the errors, and the read of each pair on the cell's side of the
    // centre disagrees with it below the pair's level
    function void place_case(tb_job job, int index, tb_edge_case found);
      tb_image centre;
      byte unsigned sector[SECTOR_BYTES];
      shortint unsigned words[CW_WORDS];
      tkn_model_make_sector(found.seed, sector);
      tkn_model_encode(sector, job.row, index, words);
      centre = image_for(job, index);
      job.cw[index].sector = sector;
      for (int n = 0; n < CW_BITS; n++) if (found.bin_values[n][2]) words[n/16][n%16] = ~words[n/16][n%16];
      centre.words = words;
      for (int pos = 1; pos <= 6; pos++) begin
        tb_image read = new;
        int pair = (pos + 1) / 2;
        bit minus = pos % 2 == 1;
        read.words = words;
        for (int n = 0; n < CW_BITS; n++)
          if (int'(found.bin_values[n][1:0]) < pair && words[n/16][n%16] == minus) read.words[n/16][n%16] = !minus;
        env.pages[page_key(job.die, job.row, job.ptype)].at_offsets[{3'(index), default_soft_offsets(job.ptype, pos)}] = read;
      end
    endfunction

    function tb_job edge_page(int die, tb_edge_case cases[8]);
      bit [7:0] mask = 0;
      tb_job job;
      foreach (cases[k]) if (cases[k] != null) mask[k] = 1;
      job = new_read(die, fresh_row(), 1, mask, POL_SOFT3);
      set_lut(job, EDGE_LUT);
      foreach (cases[k]) if (cases[k] != null) place_case(job, k, cases[k]);
      return job;
    endfunction

    // Check a placed codeword against the model's decode of the delivered reads and the search
    function void check_case(tb_job job, int index, tb_edge_case found);
      tb_cw entry = job.cw[index];
      string what = $sformatf("job %0d cw %0d (%s)", job.id, index, kind_names[found.kind]);
      require(entry != null && entry.soft_decoded, $sformatf("%s decoded softly", what));
      if (entry == null || !entry.soft_decoded) return;
      require(entry.soft_result[0] == found.info[EI_SUCCESS] && entry.soft_result[2] == found.info[EI_ITERS] &&
              entry.soft_result[3] == found.info[EI_CORRECTED],
              $sformatf("%s: the model decodes the delivered reads as the search did (success %0d, %0d iterations, %0d corrected against %0d, %0d, %0d)",
                        what, entry.soft_result[0], entry.soft_result[2], entry.soft_result[3],
                        found.info[EI_SUCCESS], found.info[EI_ITERS], found.info[EI_CORRECTED]));
      require(entry.completed && entry.last_status == ST_RECOVERED, $sformatf("%s completed as recovered", what));
      require(entry.lsd_ends == 1, $sformatf("%s ended the layered decoder once", what));
    endfunction

    // Time every decode from its last spill beat to the decoder's end. The
    // decoder starts after the spill drains, so the span holds the decode's
    // iterations and its start and end latency.
    task watch_iterations();
      tb_cw owner = null;
      longint unsigned spilled = 0;
      int done_seen = env.sb.lsd_done_seen;
      while (watch_run) begin
        @(posedge vif.clk);
        if (env.sb.lsd_done_seen < done_seen) done_seen = env.sb.lsd_done_seen;
        if (env.sb.soft_owner != owner) begin
          owner = env.sb.soft_owner;
          spilled = 0;
        end
        if (owner != null && spilled == 0 && owner.soft_spill_beats >= 870) spilled = cycle;
        if (env.sb.lsd_done_seen > done_seen) begin
          done_seen = env.sb.lsd_done_seen;
          if (owner != null && spilled != 0 && owner.soft_result[2] > 0) begin
            int span = int'(cycle - spilled);
            int per_iteration = span / owner.soft_result[2];
            timed_decodes++;
            if (per_iteration > worst_per_iteration) worst_per_iteration = per_iteration;
            tb_debug($sformatf("job %0d cw %0d: %0d cycles from the last spill beat to the end, %0d iterations",
                               owner.job.id, owner.index, span, owner.soft_result[2]));
            if (span > ITER_CYCLES_MAX * owner.soft_result[2]) begin
              iteration_misses++;
              tb_error($sformatf("job %0d cw %0d: %0d cycles for %0d soft iterations, above %0d per iteration",
                                 owner.job.id, owner.index, span, owner.soft_result[2], ITER_CYCLES_MAX));
            end
          end
          spilled = 0;
        end
      end
    endtask

    task start_watch();
      watch_run = 1;
      fork
        watch_iterations();
      join_none
    endtask

    task stop_watch(int least);
      watch_run = 0;
      @(posedge vif.clk);
      tb_info($sformatf("%0d decodes timed at the ports, worst %0d cycles per soft iteration including the decode's start and end",
                        timed_decodes, worst_per_iteration));
      require(timed_decodes >= least, $sformatf("at least %0d decodes timed", least));
    endtask

    // Check-row minima at edge 0, at the last edge and tied at both ends,
    // each in a decode of several iterations
    task test_soft_edge_minimum();
      tb_edge_case cases[4];
      tb_job jobs[4];
      int indices[4] = '{0, 7, 3, 5};
      setup(5, 8);
      load_edge_table();
      cases[0] = edge_case(EDGE_FIRST, 6, 16);
      cases[1] = edge_case(EDGE_LAST, 6, 16);
      cases[2] = edge_case(EDGE_TIE, 6, 16);
      cases[3] = edge_case(EDGE_MIXED, 8, 19);
      foreach (cases[i]) begin
        tb_edge_case one[8];
        if (cases[i] == null) continue;
        foreach (one[k]) one[k] = null;
        require(cases[i].info[EI_PLANTED] >= 100, $sformatf("%s: at least 100 checks planted", kind_names[i]));
        one[indices[i]] = cases[i];
        jobs[i] = edge_page(i, one);
      end
      require(cases[0] == null || cases[0].info[EI_AT_FIRST] >= 100, "at least 100 checks read with the minimum alone at edge 0");
      require(cases[1] == null || cases[1].info[EI_AT_LAST] >= 100, "at least 100 checks read with the minimum alone at the last edge");
      require(cases[2] == null || cases[2].info[EI_TIES] >= 100, "at least 100 checks read with a tie at both ends");
      start_watch();
      foreach (jobs[i]) if (jobs[i] != null) post(jobs[i]);
      finish_checks();
      stop_watch(4);
      report_soft();
      foreach (jobs[i]) if (jobs[i] != null) check_case(jobs[i], indices[i], cases[i]);
      require(env.sb.soft_seen == 4 && env.sb.lsd_done_seen == 4, "four soft decodes in the model and in the design");
    endtask

    // Soft codewords queued for the working set, so that each sequence is
    // granted the set as the last one releases it: error-free codewords that
    // end on the flags in iteration 1 between codewords that need several
    task test_soft_edge_back_to_back();
      tb_edge_case first[8];
      tb_edge_case second[8];
      tb_job pages[2];
      int kinds[8] = '{EDGE_CLEAN, EDGE_FIRST, EDGE_CLEAN, EDGE_LAST, EDGE_TIE, EDGE_CLEAN, EDGE_MIXED, EDGE_CLEAN};
      int clean = 0;
      int decodes = 0;
      setup(5, 8);
      load_edge_table();
      env.axi.w_ready_pm = 1000;
      env.chan.latency_min = 2;
      env.chan.latency_max = 4;
      foreach (kinds[k]) begin
        first[k] = kinds[k] == EDGE_CLEAN ? edge_case(EDGE_CLEAN, 1, 1, 0) : edge_case(kinds[k], 4, 12);
        clean += kinds[k] == EDGE_CLEAN;
      end
      second[1] = edge_case(EDGE_CLEAN, 1, 1, 0);
      second[2] = edge_case(EDGE_MIXED, 6, 16);
      second[6] = edge_case(EDGE_CLEAN, 1, 1, 0);
      clean += 2;
      pages[0] = edge_page(0, first);
      pages[1] = edge_page(1, second);
      foreach (pages[i]) decodes += $countones(pages[i].mask);
      start_watch();
      foreach (pages[i]) post(pages[i]);
      finish_checks();
      stop_watch(decodes);
      report_soft();
      tb_info($sformatf("%0d working-set grants to a codeword that waited for the set, %0d requests presented while the set was taken",
                        env.sb.sws_waiting_grants, env.sb.sws_busy_requests));
      foreach (first[k]) if (first[k] != null) check_case(pages[0], k, first[k]);
      foreach (second[k]) if (second[k] != null) check_case(pages[1], k, second[k]);
      require(seen(ST_RECOVERED, 1) == clean, $sformatf("%0d error-free codewords recovered in iteration 1", clean));
      require(env.sb.soft_seen == decodes && env.sb.lsd_done_seen == decodes,
              $sformatf("%0d soft decodes in the model and in the design", decodes));
      require(env.sb.sws_waiting_grants >= decodes - 2,
              $sformatf("at least %0d working-set grants to a waiting codeword", decodes - 2));
    endtask

    // Wait until a decode of the given owner has run the given cycles past its spill
    task wait_into_decode(tb_job job, int cycles, output bit reached);
      int waited = 0;
      int done_before = env.sb.lsd_done_seen;
      while (!(env.sb.soft_owner != null && env.sb.soft_owner.job == job &&
               env.sb.soft_owner.soft_spill_beats >= 870) && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      reached = 0;
      if (env.sb.soft_owner == null || env.sb.soft_owner.job != job) return;
      repeat (cycles) @(posedge vif.clk);
      reached = env.sb.lsd_done_seen == done_before;
    endtask

    // Reset in the middle of a soft iteration, at a cycle drawn from the seed,
    // followed at once by soft codewords with minima at the row ends
    task test_soft_edge_reset_decode();
      tb_edge_case long_case;
      tb_edge_case after[8];
      tb_edge_case tail[8];
      tb_edge_case one[8];
      tb_job job;
      tb_job next_pages[2];
      bit reached;
      int into;
      setup(5, 8);
      load_edge_table();
      long_case = edge_case(EDGE_MIXED, 14, 20, 0);
      after[0] = edge_case(EDGE_FIRST, 6, 16);
      after[1] = edge_case(EDGE_TIE, 6, 16);
      tail[4] = edge_case(EDGE_LAST, 6, 16);
      if (long_case == null) return;
      one[2] = long_case;
      job = edge_page(0, one);
      post(job);
      into = 2 * ITER_CYCLES_MAX + 150 + int'(env.rng.below(1000));
      wait_into_decode(job, into, reached);
      require(reached, $sformatf("the decode still runs %0d cycles after its spill", into));
      tb_info($sformatf("reset %0d cycles after the spill of a decode that needs %0d iterations", into,
                        long_case.info[EI_ITERS]));
      reset_phase();

      // Soft codewords posted in the first cycles after the reset
      load_edge_table();
      next_pages[0] = edge_page(1, after);
      next_pages[1] = edge_page(2, tail);
      start_watch();
      foreach (next_pages[i]) post(next_pages[i]);
      finish_checks();
      stop_watch(3);
      report_soft();
      foreach (after[k]) if (after[k] != null) check_case(next_pages[0], k, after[k]);
      foreach (tail[k]) if (tail[k] != null) check_case(next_pages[1], k, tail[k]);
      require(env.sb.soft_seen == 3 && env.sb.lsd_done_seen == 3, "three soft decodes after the reset");
    endtask

    task run(string name);
      case (name)
        "top_soft_edge_minimum": test_soft_edge_minimum();
        "top_soft_edge_back_to_back": test_soft_edge_back_to_back();
        "top_soft_edge_reset_decode": test_soft_edge_reset_decode();
        default: super.run(name);
      endcase
    endtask
  endclass


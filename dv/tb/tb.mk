# Top-level testbench

BUILD ?= build
VERILATOR ?= verilator
JOBS ?= 2
TKN_F ?= rtl/tkn.f
# The throughput and random tests run long, so the top-level build optimizes
# its C++. -O1 runs as fast as the default -Os here and compiles in about 60%
# of the time. The simulator's runtime library is compiled with -O3, because
# every assertion asks it whether assertions are on, which takes about a sixth
# of a top-level test at -O1.
TB_SIM_FLAGS ?= --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
  $(COVERAGE_FLAGS) -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O3
RUN_TESTS ?= MAKE="$(MAKE)" tools/run_tests.sh

TB_BUILD = $(BUILD)/tb
TB_CONFIGS := default soft0 rlt0
TB_PARAMS_default :=
TB_PARAMS_soft0 := -GTKN_SOFT=0
TB_PARAMS_rlt0 := -GTKN_RLT=0

TB_TESTS_default := top_clean_page top_corrected_page top_hard_fail top_erased_page \
  top_wrong_codeword_crc top_stream_errors top_read_fail_cap top_axi_errors top_invalid_desc \
  top_ring_wrap top_cq_full top_jobs_in_flight top_drain top_reset_traffic top_axi_backpressure \
  top_iter1_clear top_slow_codewords top_random top_throughput top_slot_collisions \
  top_recovery_contexts_full
TB_TESTS_default += top_soft_luts top_soft_mask top_soft_read_fail top_soft_stream_error \
  top_soft_wrong_codeword top_soft_order top_soft_hard_traffic top_soft_spill_backpressure \
  top_soft3_stats top_soft_last_iteration top_soft_reset
TB_TESTS_default += top_soft_check_pass
TB_TESTS_default += top_soft_working_set_busy
TB_TESTS_default += top_soft_skid_slot_wait
TB_TESTS_default += top_recovery_track top_recovery_retry top_recovery_valley top_recovery_soft \
  top_recovery_stale_track top_recovery_two_pages top_recovery_commit top_recovery_read_fail \
  top_recovery_caps top_recovery_order top_recovery_contexts_busy top_recovery_erased \
  top_recovery_wrong_codeword top_rlt_sweeps top_recovery_reset top_recovery_random
TB_TESTS_default += top_recovery_pilot_success top_recovery_valley_base top_recovery_valley_fail \
  top_recovery_settings top_soft_policy_track
TB_TESTS_default += top_write_page top_enc_framing top_write_backpressure top_write_reset \
  top_write_mixed top_write_fail top_stats
TB_TESTS_default += top_reset_first_cycle top_reset_ports top_soft_settings top_stats_publish \
  top_step_settings top_reset_apb top_soft_reset_phases
TB_TESTS_default += top_engine_same_cycle top_engine_wait_table top_engine_queues_full \
  top_engine_reset_queued top_engine_commit top_engine_commit_walk top_engine_commit_queued
TB_TESTS_default += top_commit_scan top_commit_parity top_commit_repeat top_commit_track_repeat \
  top_hard_batch_full
TB_TESTS_default += top_recovery_probe_order top_recovery_base_tie top_recovery_repeat_track \
  top_recovery_soft_centre top_recovery_late_response
TB_TESTS_default += top_soft_edge_minimum top_soft_edge_back_to_back top_soft_edge_reset_decode
TB_TESTS_default += top_regs_unmapped top_ring_config top_ring_min_size top_irq_rules top_clear_races
TB_TESTS_default += top_recovery_mix_tables top_recovery_mix_ring
TB_TESTS_default += top_rsp_dropped_update top_rsp_hold_marks top_rsp_hold_bound top_rsp_backpressure
TB_TESTS_default += top_apb_remote top_full_rate_backpressure top_soft_llr_switch top_soft_llr_commit_sweep
TB_TESTS_default += top_commit_soft_centre top_commit_storm top_commit_pending_write top_commit_dropped_track \
  top_rsp_all_tags
TB_TESTS_default += top_level_valley_base top_level_soft_record top_level_two_commits
TB_TESTS_default += top_admit_oversized
TB_TESTS_default += top_admit_auto_first_read
TB_TESTS_default += top_admit_record_halt
TB_TESTS_soft0 := top_soft0_smoke top_soft0_ladder top_soft0_policies top_soft0_regs
TB_TESTS_soft0 += top_soft0_reset_first_cycle top_soft0_reset_ports
TB_TESTS_soft0 += top_soft0_engine_queues_full
TB_TESTS_soft0 += top_soft0_apb_remote
TB_TESTS_soft0 += top_soft0_level_valley_base top_soft0_level_two_commits
TB_TESTS_soft0 += top_soft0_admit_oversized
TB_TESTS_soft0 += top_soft0_admit_auto_first_read
TB_TESTS_soft0 += top_soft0_admit_record_halt
TB_TESTS_rlt0 := top_rlt0_smoke top_rlt0_ladder top_rlt0_regs top_rlt0_reset_first_cycle \
  top_rlt0_reset_ports
TB_TESTS_rlt0 += top_rlt0_engine_queues_full top_rlt0_engine_reset_queued
TB_TESTS_rlt0 += top_rlt0_apb_remote

# Extra simulator arguments, for example +VERBOSE
TB_RUN_FLAGS ?=

# Seeds per test: three for the random tests, four for the commit offsets of
# top_commit_scan and for the mixed recovery with the completion ring
# halted, and two for the tables of top_commit_repeat, for each
# register and ring edge test, for each response port test and for the
# commit storm, the pending shadow writes and the dropped tracking update.
# The record write errors of the admission tests take four, so that the error
# meets the write port in different states.
TB_SEEDS_top_random := 11 12 13
TB_SEEDS_top_recovery_random := 21 22 23
TB_SEEDS_top_commit_scan := 31 32 33 34
TB_SEEDS_top_commit_repeat := 41 42
TB_SEEDS_top_soft_edge_minimum := 51 52
TB_SEEDS_top_soft_edge_back_to_back := 53 54
TB_SEEDS_top_soft_edge_reset_decode := 55 56
TB_SEEDS_top_regs_unmapped := 51 52
TB_SEEDS_top_ring_config := 53 54
TB_SEEDS_top_ring_min_size := 55 56
TB_SEEDS_top_irq_rules := 57 58
TB_SEEDS_top_clear_races := 59 60
TB_SEEDS_top_recovery_mix_tables := 71 72
TB_SEEDS_top_recovery_mix_ring := 81 82 83 84
TB_SEEDS_top_rsp_dropped_update := 51 52
TB_SEEDS_top_rsp_hold_marks := 53 54 61 62
TB_SEEDS_top_rsp_hold_bound := 55 56
TB_SEEDS_top_rsp_backpressure := 57 58
TB_SEEDS_top_apb_remote := 61 62
TB_SEEDS_top_commit_storm := 61 62
TB_SEEDS_top_commit_pending_write := 63 64
TB_SEEDS_top_commit_dropped_track := 65 66
TB_SEEDS_top_admit_record_halt := 91 92 93 94
TB_SEEDS_top_soft0_admit_record_halt := 91 92 93 94
tb_seeds = $(or $(TB_SEEDS_$(1)),1)

TOP_TESTS += $(foreach config,$(TB_CONFIGS),$(addprefix test-,$(TB_TESTS_$(config))))

# Every checker file binds its checker
TB_CHECKERS = $(wildcard dv/checkers/*.sv)
TB_MODEL_SRCS = $(or $(MODEL_SRCS),$(filter-out %selftest.c,$(wildcard dv/model/*.c)))
TB_SV := dv/tb/tkn_tb_if.sv dv/tb/tkn_tb_pkg.sv dv/tb/tkn_tb_axi.sv dv/tb/tkn_tb_chan.sv \
  dv/tb/tkn_tb_host_stream.sv dv/tb/tkn_tb.sv
# Probes bound into the RTL units for the scoreboard; the gate-level build has no units to bind to
TB_PROBES := dv/tb/tkn_tb_lsd_probe.sv dv/tb/tkn_tb_cbm_probe.sv dv/tb/tkn_tb_llr_probe.sv \
  dv/tb/tkn_tb_sfb_probe.sv
TB_DEPS = $(TB_SV) $(TB_PROBES) $(wildcard dv/tb/*.svh) $(wildcard dv/checkers/*.sv) \
  $(TB_MODEL_SRCS) $(wildcard dv/model/*.h dv/model/*.svh sw/*.h) $(TKN_F) \
  $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/include/*.vh)

.PHONY: test-top $(addprefix test-,$(foreach config,$(TB_CONFIGS),$(TB_TESTS_$(config))))

test-top:
	@$(RUN_TESTS) top $(TOP_TESTS)

# The C side is compiled as C, since the simulator build compiles sources as C++
TB_CC ?= gcc
TB_CFLAGS = -std=gnu99 -O2 -I sw -I dv/model -I $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
# The recovery-policy model is the testbench's own and links beside the model team's sources
TB_REC_SRCS := dv/model/tkn_model_rec.c
TB_C_SRCS = dv/tb/tkn_tb_regs.c $(TB_MODEL_SRCS) $(filter-out $(TB_MODEL_SRCS),$(TB_REC_SRCS))
# Soft codewords with check minima at the row ends, built with the model
TB_C_SRCS += dv/tb/tkn_tb_soft_edge.c
TB_C_LIB = $(TB_BUILD)/libtkn_tb_c.a

$(TB_C_LIB): $(TB_C_SRCS) $(wildcard dv/model/*.h sw/*.h) dv/tb/tb.mk
	@mkdir -p $(TB_BUILD)/c
	@rm -f $@
	@for source in $(TB_C_SRCS); do \
	  $(TB_CC) $(TB_CFLAGS) -c $$source -o $(TB_BUILD)/c/$$(basename $$source .c).o || exit 1; \
	done
	@ar rcs $@ $(addprefix $(TB_BUILD)/c/,$(notdir $(TB_C_SRCS:.c=.o)))

# One build per configuration, shared by its tests
$(TB_BUILD)/%/obj/sim: $(TB_DEPS) $(TB_C_LIB)
	@mkdir -p $(TB_BUILD)/$*
	@echo "tb: building the $* configuration"
	@# Verilator does not track the C library, so drop the old binary to force the link
	@rm -f $@
	@flock $(TB_BUILD)/$*.lock $(VERILATOR) $(TB_SIM_FLAGS) -Wno-fatal --timescale 1ns/1ps --top-module tkn_tb \
	  -Mdir $(TB_BUILD)/$*/obj -o sim $(TB_PARAMS_$*) -f $(TKN_F) +incdir+dv/model +incdir+dv/tb \
	  $(TB_CHECKERS) $(TB_SV) $(TB_PROBES) $(abspath $(TB_C_LIB)) -LDFLAGS -lz \
	  > $(TB_BUILD)/$*/build.log 2>&1 || { cat $(TB_BUILD)/$*/build.log; exit 1; }

# Run one test on each of its seeds and summarize. Each run leaves its
# coverage data beside its log.
define tb_test_rule
test-$(1): $(TB_BUILD)/$(2)/obj/sim
	@mkdir -p $(TB_BUILD)/logs
	@passed=0; failed=0; \
	for seed in $(call tb_seeds,$(1)); do \
	  log=$(TB_BUILD)/logs/$(1)-$$$$seed.log; \
	  rm -f $(TB_BUILD)/logs/$(1)-$$$$seed.dat; \
	  if $(TB_BUILD)/$(2)/obj/sim +TEST=$(1) +SEED=$$$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$$$seed +verilator+coverage+file+$(TB_BUILD)/logs/$(1)-$$$$seed.dat \
	      $(TB_RUN_FLAGS) 2>&1 | tee $$$$log && \
	      grep -q "^RESULT $(1) PASSED" $$$$log && ! grep -q "%Error" $$$$log; then \
	    passed=$$$$((passed + 1)); \
	  else \
	    failed=$$$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$$$passed passed, $$$$failed failed"; \
	[ $$$$failed -eq 0 ]
endef

$(foreach config,$(TB_CONFIGS),$(foreach test,$(TB_TESTS_$(config)),\
  $(eval $(call tb_test_rule,$(test),$(config)))))

# Worst cycles per soft iteration that the layered decoder's checker saw in the
# soft tests, against the 700-cycle target
TB_LATENCY_TESTS := top_soft_luts top_soft_last_iteration top_soft_hard_traffic top_recovery_soft
TB_SOFT_ITER_TARGET := 700

.PHONY: soft-latency test-rec_selftest

soft-latency: $(addprefix test-,$(TB_LATENCY_TESTS))
	@worst=$$(cat $(foreach test,$(TB_LATENCY_TESTS),$(TB_BUILD)/logs/$(test)-*.log) \
	  | sed -n 's/.*lsd: worst iteration \([0-9][0-9]*\) cycles.*/\1/p' | sort -n | tail -1); \
	if [ -z "$$worst" ]; then echo "soft-latency: no layered-decoder checker line in the soft test logs"; exit 1; fi; \
	grep -h "lsd: worst iteration" $(foreach test,$(TB_LATENCY_TESTS),$(TB_BUILD)/logs/$(test)-*.log); \
	echo "soft-latency: worst $$worst cycles per soft iteration, target at most $(TB_SOFT_ITER_TARGET)"; \
	[ $$worst -le $(TB_SOFT_ITER_TARGET) ]

# Recovery-policy model self-test: valley arithmetic, valley per page type, caps
TB_REC_SELFTEST := $(TB_BUILD)/rec_selftest

$(TB_REC_SELFTEST): dv/tb/tkn_tb_rec_selftest.c $(TB_MODEL_SRCS) $(TB_REC_SRCS) $(wildcard dv/model/*.h sw/*.h)
	@mkdir -p $(TB_BUILD)
	$(TB_CC) $(TB_CFLAGS) -Wall -Wextra -o $@ dv/tb/tkn_tb_rec_selftest.c \
	  $(filter-out %_open.c,$(TB_MODEL_SRCS)) $(filter-out $(TB_MODEL_SRCS),$(TB_REC_SRCS)) -lz -lm

test-rec_selftest: $(TB_REC_SELFTEST)
	$(TB_REC_SELFTEST) $(or $(MODEL_CODE_VH),rtl/include/tkn_code.vh)

MODEL_TESTS += test-rec_selftest


# Common unit tests

UNIT_TESTS += test-unit_common

COMMON_TESTS := fifo rot lfsr crc ram ram_synth ram_collision rst_sync
COMMON_BUILD = $(BUILD)/unit/common
COMMON_SOURCES := -Irtl/include -f rtl/common.f dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_ram_chk.sv \
  dv/unit/common/common_binds.sv

.PHONY: test-unit_common $(addprefix test-unit_common-,$(COMMON_TESTS))

test-unit_common:
	@$(RUN_TESTS) unit_common $(addprefix test-unit_common-,$(COMMON_TESTS))

test-unit_common-fifo:
	$(call tkn_sim,$(COMMON_BUILD)/fifo,tb_fifo,$(COMMON_SOURCES) dv/unit/common/tb_fifo.sv,)

test-unit_common-rot:
	$(call tkn_sim,$(COMMON_BUILD)/rot,tb_rot,$(COMMON_SOURCES) dv/unit/common/tb_rot.sv,)

test-unit_common-lfsr:
	$(call tkn_sim,$(COMMON_BUILD)/lfsr,tb_lfsr,$(COMMON_SOURCES) dv/unit/common/tb_lfsr.sv,\
	  +keystream_file=dv/tests/cases/scr_lfsr_keystream.hex)

# zlib's crc32() is the reference
test-unit_common-crc:
	$(call tkn_sim,$(COMMON_BUILD)/crc,tb_crc,$(COMMON_SOURCES) dv/unit/common/tb_crc.sv \
	  $(CURDIR)/dv/unit/common/crc_dpi.c -LDFLAGS -lz,)

test-unit_common-ram:
	$(call tkn_sim,$(COMMON_BUILD)/ram,tb_ram,$(COMMON_SOURCES) dv/unit/common/tb_ram.sv,)

test-unit_common-ram_synth:
	$(call tkn_sim,$(COMMON_BUILD)/ram_synth,tb_ram,+define+TKN_SYNTH $(MACRO_MODELS) \
	  $(COMMON_SOURCES) dv/unit/common/tb_ram.sv,)

test-unit_common-rst_sync:
	$(call tkn_sim,$(COMMON_BUILD)/rst_sync,tb_rst_sync,$(COMMON_SOURCES) dv/unit/common/tb_rst_sync.sv,)

# The checker must stop this run on its deliberate collision
test-unit_common-ram_collision:
	@mkdir -p $(COMMON_BUILD)/ram_collision
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_ram_collision -Mdir $(COMMON_BUILD)/ram_collision/obj \
	  -o sim $(COMMON_SOURCES) dv/unit/common/tb_ram_collision.sv > $(COMMON_BUILD)/ram_collision/build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/ram_collision/build.log; exit 1; }
	@if $(COMMON_BUILD)/ram_collision/obj/sim $(SIM_RUN_FLAGS) \
	    +verilator+coverage+file+$(COMMON_BUILD)/ram_collision/coverage.dat > $(COMMON_BUILD)/ram_collision/run.log 2>&1; then \
	  cat $(COMMON_BUILD)/ram_collision/run.log; echo "ram_collision: the run ended cleanly"; exit 1; fi
	@cat $(COMMON_BUILD)/ram_collision/run.log
	@if grep -q 'a_no_collision' $(COMMON_BUILD)/ram_collision/run.log; then \
	  echo "ram_collision: tkn_ram_chk stopped the run as expected"; \
	  echo "1 passed, 0 failed"; \
	else \
	  echo "ram_collision: the run failed without the collision assertion"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi

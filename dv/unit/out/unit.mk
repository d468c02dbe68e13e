# Output unit test

UNIT_TESTS += unit_out

UNIT_OUT_BUILD = $(BUILD)/unit_out
UNIT_OUT_SOURCES := -Irtl/include rtl/common/tkn_fifo.v rtl/common/tkn_crc32.v -f rtl/out/out.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_out_chk.sv dv/unit/out/tb_out.sv \
  $(CURDIR)/dv/unit/out/tb_out_crc.c -LDFLAGS -lz

.PHONY: test-unit_out

# zlib's crc32() gives the expected CRC of every codeword
test-unit_out:
	$(call tkn_sim,$(UNIT_OUT_BUILD),tb_out,$(UNIT_OUT_SOURCES),)

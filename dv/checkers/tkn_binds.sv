// Checker bindings of the shared modules

bind tkn_fifo tkn_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind tkn_ram_1r1w tkn_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind tkn_ram_1p tkn_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (en && we),
    .wr_addr(addr),
    .rd_en  (en && !we),
    .rd_addr(addr)
);

// Checker binds, one per checked module

bind gsn_ram_sp gsn_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind gsn_ram_1r1w gsn_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

// Protocol monitors on the analyzer testbench's port signals

bind slk_tb_analyzer_top slk_tb_apb_monitor #(
    .LONG_ACCESS_LOW (WINDOW_LOW),
    .LONG_ACCESS_HIGH(WINDOW_HIGH),
    .RESET_DATA_ZERO (1'b0)
) u_apb_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
);

bind slk_tb_analyzer_top slk_tb_analyzer_axis_monitor u_axis_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tlast(s_axis_tlast)
);

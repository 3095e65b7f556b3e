// Protocol monitors on the system testbench's port signals

bind slk_tb_system slk_tb_apb_monitor u_apb_monitor (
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

bind slk_tb_system slk_tb_axis_monitor u_axis_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata(m_axis_tdata),
    .tlast(m_axis_tlast)
);

bind slk_tb_system slk_tb_apb_monitor #(
    .LONG_ACCESS_LOW (WINDOW_LOW),
    .LONG_ACCESS_HIGH(WINDOW_HIGH),
    .RESET_DATA_ZERO (1'b0)
) u_analyzer_apb_monitor (
    .clk(clk),
    .rst_n(analyzer_rst_n),
    .psel(analyzer_psel),
    .penable(analyzer_penable),
    .pwrite(analyzer_pwrite),
    .paddr(analyzer_paddr),
    .pwdata(analyzer_pwdata),
    .pstrb(analyzer_pstrb),
    .prdata(analyzer_prdata),
    .pready(analyzer_pready),
    .pslverr(analyzer_pslverr)
);

bind slk_tb_system slk_tb_analyzer_axis_monitor u_analyzer_axis_monitor (
    .clk(clk),
    .rst_n(analyzer_rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tlast(s_axis_tlast)
);

// Protocol and port monitors on the filter system testbench's signals

bind slk_tb_filter_system slk_tb_apb_monitor #(
    .RESET_DATA_ZERO(1'b0)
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

bind slk_tb_filter_system slk_tb_filter_port_monitor u_port_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tlast(s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .irq(irq)
);

bind slk_tb_filter_system slk_tb_apb_monitor #(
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

bind slk_tb_filter_system slk_tb_analyzer_axis_monitor u_analyzer_axis_monitor (
    .clk(clk),
    .rst_n(analyzer_rst_n),
    .tvalid(analyzer_tvalid),
    .tready(analyzer_tready),
    .tdata(analyzer_tdata),
    .tlast(analyzer_tlast)
);

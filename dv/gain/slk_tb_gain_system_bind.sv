// Protocol and port monitors on the gain system testbench's signals

bind slk_tb_gain_system slk_tb_apb_monitor u_apb_monitor (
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

bind slk_tb_gain_system slk_tb_axis_monitor u_axis_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata(m_axis_tdata),
    .tlast(m_axis_tlast)
);

bind slk_tb_gain_system slk_tb_apb_monitor #(
    .RESET_DATA_ZERO(1'b0)
) u_gain_apb_monitor (
    .clk(clk),
    .rst_n(gain_rst_n),
    .psel(gain_psel),
    .penable(gain_penable),
    .pwrite(gain_pwrite),
    .paddr(gain_paddr),
    .pwdata(gain_pwdata),
    .pstrb(gain_pstrb),
    .prdata(gain_prdata),
    .pready(gain_pready),
    .pslverr(gain_pslverr)
);

bind slk_tb_gain_system slk_tb_analyzer_axis_monitor u_gain_axis_monitor (
    .clk(clk),
    .rst_n(gain_rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tlast(s_axis_tlast)
);

bind slk_tb_gain_system slk_tb_gain_port_monitor #(
    .CHANNELS  (NUM_CHANNELS),
    .CODE_W    (CODE_W),
    .CODE_RESET(CODE_RESET)
) u_port_monitor (
    .clk(clk),
    .rst_n(gain_rst_n),
    .gain_code(gain_code),
    .gain_strobe(gain_strobe),
    .irq(irq)
);

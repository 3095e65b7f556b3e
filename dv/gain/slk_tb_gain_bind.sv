// Protocol and port monitors on the gain testbench's signals

bind slk_tb_gain_top slk_tb_apb_monitor #(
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

bind slk_tb_gain_top slk_tb_analyzer_axis_monitor u_axis_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tlast(s_axis_tlast)
);

bind slk_tb_gain_top slk_tb_gain_port_monitor #(
    .CHANNELS  (CHANNELS),
    .CODE_W    (CODE_W),
    .CODE_RESET(CODE_RESET)
) u_port_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .gain_code(gain_code),
    .gain_strobe(gain_strobe),
    .irq(irq)
);

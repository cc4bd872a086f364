// Clock, interface and DUT shared by the top-level testbenches
logic clk = 1'b0;
always #1 clk = ~clk;

xt_tb_if vif (.clk(clk));

xt_top dut (
    .clk                 (clk),
    .rst_n               (vif.rst_n),
    .s_axis_sample_tvalid(vif.sample_tvalid),
    .s_axis_sample_tready(vif.sample_tready),
    .s_axis_sample_tdata (vif.sample_tdata),
    .s_axis_sample_tuser (vif.sample_tuser),
    .s_axis_sample_tlast (vif.sample_tlast),
    .s_axil_awvalid      (vif.awvalid),
    .s_axil_awready      (vif.awready),
    .s_axil_awaddr       (vif.awaddr),
    .s_axil_awprot       (vif.awprot),
    .s_axil_wvalid       (vif.wvalid),
    .s_axil_wready       (vif.wready),
    .s_axil_wdata        (vif.wdata),
    .s_axil_wstrb        (vif.wstrb),
    .s_axil_bvalid       (vif.bvalid),
    .s_axil_bready       (vif.bready),
    .s_axil_bresp        (vif.bresp),
    .s_axil_arvalid      (vif.arvalid),
    .s_axil_arready      (vif.arready),
    .s_axil_araddr       (vif.araddr),
    .s_axil_arprot       (vif.arprot),
    .s_axil_rvalid       (vif.rvalid),
    .s_axil_rready       (vif.rready),
    .s_axil_rdata        (vif.rdata),
    .s_axil_rresp        (vif.rresp),
    .m_axis_meas_tvalid  (vif.meas_tvalid),
    .m_axis_meas_tready  (vif.meas_tready),
    .m_axis_meas_tdata   (vif.meas_tdata),
    .m_axis_meas_tlast   (vif.meas_tlast),
    .time_strobe         (vif.time_strobe),
    .irq                 (vif.irq)
);

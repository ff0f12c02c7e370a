module kc_qr_tb;

  logic clk, rst_ni;
  logic [7:0] inst_id;
  logic [3:0] irq;

  // apb subordinate
  logic s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_pready, s_apb_pslverr;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata, s_apb_prdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;

  // axi manager, fields shared by both address channels
  logic [3:0] m_axi_awid, m_axi_arid, m_axi_awcache, m_axi_arcache, m_axi_awqos, m_axi_arqos;
  logic [31:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic m_axi_awlock, m_axi_arlock, m_axi_awvalid, m_axi_arvalid, m_axi_awready, m_axi_arready;

  // axi data and responses
  logic [255:0] m_axi_wdata, m_axi_rdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast, m_axi_wvalid, m_axi_wready, m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic [3:0] m_axi_bid, m_axi_rid;
  logic [1:0] m_axi_bresp, m_axi_rresp;
  logic m_axi_bvalid, m_axi_bready;

  kc_qr u_kc_qr (
      .clk_i(clk), .rst_ni(rst_ni), .inst_id_i(inst_id), .irq_o(irq),
      .psel_i(s_apb_psel), .penable_i(s_apb_penable), .pwrite_i(s_apb_pwrite),
      .paddr_i(s_apb_paddr), .pwdata_i(s_apb_pwdata), .pstrb_i(s_apb_pstrb), .pprot_i(s_apb_pprot),
      .prdata_o(s_apb_prdata), .pready_o(s_apb_pready), .pslverr_o(s_apb_pslverr),
      .m_axi_awid_o(m_axi_awid), .m_axi_awaddr_o(m_axi_awaddr), .m_axi_awlen_o(m_axi_awlen),
      .m_axi_awsize_o(m_axi_awsize), .m_axi_awburst_o(m_axi_awburst), .m_axi_awlock_o(m_axi_awlock),
      .m_axi_awcache_o(m_axi_awcache), .m_axi_awprot_o(m_axi_awprot), .m_axi_awqos_o(m_axi_awqos),
      .m_axi_awvalid_o(m_axi_awvalid), .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o(m_axi_wdata), .m_axi_wstrb_o(m_axi_wstrb), .m_axi_wlast_o(m_axi_wlast),
      .m_axi_wvalid_o(m_axi_wvalid), .m_axi_wready_i(m_axi_wready),
      .m_axi_bid_i(m_axi_bid), .m_axi_bresp_i(m_axi_bresp), .m_axi_bvalid_i(m_axi_bvalid),
      .m_axi_bready_o(m_axi_bready),
      .m_axi_arid_o(m_axi_arid), .m_axi_araddr_o(m_axi_araddr), .m_axi_arlen_o(m_axi_arlen),
      .m_axi_arsize_o(m_axi_arsize), .m_axi_arburst_o(m_axi_arburst), .m_axi_arlock_o(m_axi_arlock),
      .m_axi_arcache_o(m_axi_arcache), .m_axi_arprot_o(m_axi_arprot), .m_axi_arqos_o(m_axi_arqos),
      .m_axi_arvalid_o(m_axi_arvalid), .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i(m_axi_rid), .m_axi_rdata_i(m_axi_rdata), .m_axi_rresp_i(m_axi_rresp),
      .m_axi_rlast_i(m_axi_rlast), .m_axi_rvalid_i(m_axi_rvalid), .m_axi_rready_o(m_axi_rready)
  );

endmodule

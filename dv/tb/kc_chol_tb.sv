module kc_chol_tb #(
    parameter int unsigned NumDotUnits = 8
);

  logic         clk;
  logic         rst_ni;
  logic [  7:0] inst_id;

  // apb subordinate
  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [ 11:0] s_apb_paddr;
  logic [ 31:0] s_apb_pwdata;
  logic [  3:0] s_apb_pstrb;
  logic [  2:0] s_apb_pprot;
  logic [ 31:0] s_apb_prdata;
  logic         s_apb_pready;
  logic         s_apb_pslverr;

  // axi manager
  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [  3:0] irq;

  // a netlist has its dot-unit count built in and takes no parameter
`ifdef KC_NETLIST
  kc_chol u_kc_chol (
`else
  kc_chol #(
      .NumDotUnits(NumDotUnits)
  ) u_kc_chol (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .inst_id_i      (inst_id),
      .psel_i         (s_apb_psel),
      .penable_i      (s_apb_penable),
      .pwrite_i       (s_apb_pwrite),
      .paddr_i        (s_apb_paddr),
      .pwdata_i       (s_apb_pwdata),
      .pstrb_i        (s_apb_pstrb),
      .pprot_i        (s_apb_pprot),
      .prdata_o       (s_apb_prdata),
      .pready_o       (s_apb_pready),
      .pslverr_o      (s_apb_pslverr),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awlock_o (m_axi_awlock),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awqos_o  (m_axi_awqos),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arlock_o (m_axi_arlock),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arqos_o  (m_axi_arqos),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i    (m_axi_rid),
      .m_axi_rdata_i  (m_axi_rdata),
      .m_axi_rresp_i  (m_axi_rresp),
      .m_axi_rlast_i  (m_axi_rlast),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready),
      .irq_o          (irq)
  );

endmodule

`include "kc_assert.svh"

module kc_dma
  import kc_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kc_client_cfg_t   [NumClients-1:0] cfg_i,
    // descriptor fetch
    input  logic                              desc_rd_req_valid_i,
    input  kc_desc_rd_req_t                   desc_rd_req_i,
    output logic                              desc_rd_req_ready_o,
    output logic             [NumClients-1:0] desc_rd_drop_o,
    output logic                              desc_rd_beat_valid_o,
    output kc_desc_rd_beat_t                  desc_rd_beat_o,
    // matrix loads
    input  logic                              load_req_valid_i,
    input  kc_load_req_t                      load_req_i,
    output logic                              load_req_ready_o,
    output logic                              load_done_valid_o,
    output kc_load_done_t                     load_done_o,
    // frame to slot transfer
    input  logic                              xfer_req_valid_i,
    input  kc_xfer_req_t                      xfer_req_i,
    output logic                              xfer_req_ready_o,
    output logic                              xfer_done_valid_o,
    output logic             [    FrameW-1:0] xfer_done_frame_o,
    output logic                              xfer_wr_valid_o,
    output kc_slot_wr_t                       xfer_wr_o,
    output logic                              slot_start_valid_o,
    output kc_slot_start_t                    slot_start_o,
    input  logic                              slot_start_ready_i,
    // writeback
    input  logic                              wb_valid_i,
    input  kc_wb_t                            wb_i,
    output logic                              wb_ready_o,
    output logic                              wr_done_valid_o,
    output kc_wr_done_t                       wr_done_o,
    // records
    input  logic                              rec_req_valid_i,
    input  kc_rec_req_t                       rec_req_i,
    output logic                              rec_req_ready_o,
    output logic                              rec_ack_valid_o,
    output kc_rec_ack_t                       rec_ack_o,
    output logic             [NumClients-1:0] rec_pending_o,
    // axi write address
    output logic             [    AxiIdW-1:0] m_axi_awid_o,
    output logic             [     AddrW-1:0] m_axi_awaddr_o,
    output logic             [   AxiLenW-1:0] m_axi_awlen_o,
    output logic             [           2:0] m_axi_awsize_o,
    output logic             [           1:0] m_axi_awburst_o,
    output logic                              m_axi_awlock_o,
    output logic             [           3:0] m_axi_awcache_o,
    output logic             [           2:0] m_axi_awprot_o,
    output logic             [           3:0] m_axi_awqos_o,
    output logic                              m_axi_awvalid_o,
    input  logic                              m_axi_awready_i,
    // axi write data
    output logic             [     DataW-1:0] m_axi_wdata_o,
    output logic             [     StrbW-1:0] m_axi_wstrb_o,
    output logic                              m_axi_wlast_o,
    output logic                              m_axi_wvalid_o,
    input  logic                              m_axi_wready_i,
    // axi write response
    input  logic             [    AxiIdW-1:0] m_axi_bid_i,
    input  logic             [           1:0] m_axi_bresp_i,
    input  logic                              m_axi_bvalid_i,
    output logic                              m_axi_bready_o,
    // axi read address
    output logic             [    AxiIdW-1:0] m_axi_arid_o,
    output logic             [     AddrW-1:0] m_axi_araddr_o,
    output logic             [   AxiLenW-1:0] m_axi_arlen_o,
    output logic             [           2:0] m_axi_arsize_o,
    output logic             [           1:0] m_axi_arburst_o,
    output logic                              m_axi_arlock_o,
    output logic             [           3:0] m_axi_arcache_o,
    output logic             [           2:0] m_axi_arprot_o,
    output logic             [           3:0] m_axi_arqos_o,
    output logic                              m_axi_arvalid_o,
    input  logic                              m_axi_arready_i,
    // axi read data
    input  logic             [    AxiIdW-1:0] m_axi_rid_i,
    input  logic             [     DataW-1:0] m_axi_rdata_i,
    input  logic             [           1:0] m_axi_rresp_i,
    input  logic                              m_axi_rlast_i,
    input  logic                              m_axi_rvalid_i,
    output logic                              m_axi_rready_o
);

  logic                  land_wr_valid;
  logic [    FrameW-1:0] land_wr_frame;
  logic [FrameBeatW-1:0] land_wr_beat;
  logic [     DataW-1:0] land_wr_data;

  // read contexts
  kc_dma_rd u_rd (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .desc_rd_req_valid_i (desc_rd_req_valid_i),
      .desc_rd_req_i       (desc_rd_req_i),
      .desc_rd_req_ready_o (desc_rd_req_ready_o),
      .desc_rd_drop_o      (desc_rd_drop_o),
      .desc_rd_beat_valid_o(desc_rd_beat_valid_o),
      .desc_rd_beat_o      (desc_rd_beat_o),
      .load_req_valid_i    (load_req_valid_i),
      .load_req_i          (load_req_i),
      .load_req_ready_o    (load_req_ready_o),
      .load_done_valid_o   (load_done_valid_o),
      .load_done_o         (load_done_o),
      .land_wr_valid_o     (land_wr_valid),
      .land_wr_frame_o     (land_wr_frame),
      .land_wr_beat_o      (land_wr_beat),
      .land_wr_data_o      (land_wr_data),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arlock_o      (m_axi_arlock_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o),
      .m_axi_arqos_o       (m_axi_arqos_o),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o)
  );

  // landing buffer and unpacker
  kc_dma_xfer u_xfer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .land_wr_valid_i   (land_wr_valid),
      .land_wr_frame_i   (land_wr_frame),
      .land_wr_beat_i    (land_wr_beat),
      .land_wr_data_i    (land_wr_data),
      .xfer_req_valid_i  (xfer_req_valid_i),
      .xfer_req_i        (xfer_req_i),
      .xfer_req_ready_o  (xfer_req_ready_o),
      .xfer_done_valid_o (xfer_done_valid_o),
      .xfer_done_frame_o (xfer_done_frame_o),
      .xfer_wr_valid_o   (xfer_wr_valid_o),
      .xfer_wr_o         (xfer_wr_o),
      .slot_start_valid_o(slot_start_valid_o),
      .slot_start_o      (slot_start_o),
      .slot_start_ready_i(slot_start_ready_i)
  );

  // writes and responses
  kc_dma_wr u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .load_req_valid_i(load_req_valid_i),
      .load_req_ready_i(load_req_ready_o),
      .load_req_i      (load_req_i),
      .wb_valid_i      (wb_valid_i),
      .wb_i            (wb_i),
      .wb_ready_o      (wb_ready_o),
      .wr_done_valid_o (wr_done_valid_o),
      .wr_done_o       (wr_done_o),
      .rec_req_valid_i (rec_req_valid_i),
      .rec_req_i       (rec_req_i),
      .rec_req_ready_o (rec_req_ready_o),
      .rec_ack_valid_o (rec_ack_valid_o),
      .rec_ack_o       (rec_ack_o),
      .rec_pending_o   (rec_pending_o),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o)
  );

  // handshakes into the dma
  `KC_ASSERT(dma_wb_stable_a, wb_valid_i && !wb_ready_o |=> wb_valid_i && $stable(wb_i))
  `KC_ASSERT(dma_rec_req_stable_a,
             rec_req_valid_i && !rec_req_ready_o |=> rec_req_valid_i && $stable(rec_req_i))
  `KC_ASSERT(dma_load_req_stable_a,
             load_req_valid_i && !load_req_ready_o |=> load_req_valid_i && $stable(load_req_i))
  `KC_ASSERT(dma_xfer_req_stable_a,
             xfer_req_valid_i && !xfer_req_ready_o |=> xfer_req_valid_i && $stable(xfer_req_i))

endmodule

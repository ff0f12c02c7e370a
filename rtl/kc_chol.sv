`include "kc_assert.svh"

module kc_chol
  import kc_pkg::*;
#(
    // dot units built, 8 in the shipped block, 4, 2 or 1 for the routing configuration
    parameter int unsigned NumDotUnits = NumDot
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [           7:0] inst_id_i,
    // apb subordinate
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    // axi write address
    output logic [    AxiIdW-1:0] m_axi_awid_o,
    output logic [     AddrW-1:0] m_axi_awaddr_o,
    output logic [   AxiLenW-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic [           3:0] m_axi_awqos_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    // axi write data
    output logic [     DataW-1:0] m_axi_wdata_o,
    output logic [     StrbW-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    // axi write response
    input  logic [    AxiIdW-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    // axi read address
    output logic [    AxiIdW-1:0] m_axi_arid_o,
    output logic [     AddrW-1:0] m_axi_araddr_o,
    output logic [   AxiLenW-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic [           3:0] m_axi_arqos_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    // axi read data
    input  logic [    AxiIdW-1:0] m_axi_rid_i,
    input  logic [     DataW-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    // interrupts
    output logic [NumClients-1:0] irq_o
);

  logic rst_n;

  // client settings
  kc_client_cfg_t [NumClients-1:0] cfg;

  // descriptor fetch
  logic desc_rd_req_valid;
  kc_desc_rd_req_t desc_rd_req;
  logic desc_rd_req_ready;
  logic [NumClients-1:0] desc_rd_drop;
  logic desc_rd_beat_valid;
  kc_desc_rd_beat_t desc_rd_beat;
  logic [DescBeatW-1:0] parse_beat;
  kc_desc_check_t parse_check;
  logic [CholPayloadW-1:0] parse_payload;

  // client queues
  logic [NumClients-1:0] desc_valid;
  logic [NumClients-1:0][$bits(kc_job_desc_t)-1:0] desc_entry;
  kc_job_desc_t [NumClients-1:0] desc;
  logic [NumClients-1:0] desc_pop;

  // loads and transfers
  logic load_req_valid;
  kc_load_req_t load_req;
  logic load_req_ready;
  logic load_done_valid;
  kc_load_done_t load_done;
  logic xfer_req_valid;
  kc_xfer_req_t xfer_req;
  logic xfer_req_ready;
  logic xfer_done_valid;
  logic [FrameW-1:0] xfer_done_frame;
  logic xfer_wr_valid;
  kc_slot_wr_t xfer_wr;
  logic slot_start_valid;
  kc_slot_start_t slot_start;
  logic slot_start_ready;

  // compute
  logic rd_valid;
  logic [SlotW-1:0] rd_slot;
  kc_slot_rows_t rd_rows;
  logic issue_valid;
  kc_issue_t issue;
  logic res_ready_valid;
  kc_res_ready_t res_ready;
  logic pivot_valid;
  kc_pivot_t pivot;
  logic root_req_valid;
  kc_pivot_t root_req;
  logic root_valid;
  kc_root_t root;
  logic scale_valid;
  kc_scale_cmd_t scale;
  logic res_wr_valid;
  kc_slot_wr_t res_wr;
  logic col_done_valid;
  kc_col_done_t col_done;
  logic recip_wr_valid;
  kc_recip_wr_t recip_wr;
  logic recip_rd_valid;
  logic [SlotW-1:0] recip_rd_slot;
  kc_recip_t [MaxOrder-1:0] recip_rd;
  logic step_rd_valid;
  logic [SlotW-1:0] step_rd_slot;
  logic [IdxW-1:0] step_rd_idx;
  kc_recip_t step_rd;

  // writeback and completion
  logic wb_valid;
  kc_wb_t wb;
  logic wb_ready;
  logic slot_done_valid;
  kc_slot_done_t slot_done;
  logic wr_done_valid;
  kc_wr_done_t wr_done;
  logic rec_req_valid;
  kc_rec_req_t rec_req;
  logic rec_req_ready;
  logic rec_ack_valid;
  kc_rec_ack_t rec_ack;
  logic [NumClients-1:0] client_busy;
  logic [NumClients-1:0] rec_pending;

  // reset release
  kc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // registers and client queues
  kc_regs #(
      .NumDotUnits(NumDotUnits)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .inst_id_i           (inst_id_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .cfg_o               (cfg),
      .desc_rd_req_valid_o (desc_rd_req_valid),
      .desc_rd_req_o       (desc_rd_req),
      .desc_rd_req_ready_i (desc_rd_req_ready),
      .desc_rd_drop_i      (desc_rd_drop),
      .desc_rd_beat_valid_i(desc_rd_beat_valid),
      .desc_rd_beat_i      (desc_rd_beat),
      .parse_beat_o        (parse_beat),
      .parse_check_i       (parse_check),
      .parse_payload_i     (parse_payload),
      .desc_valid_o        (desc_valid),
      .desc_o              (desc_entry),
      .desc_pop_i          (desc_pop),
      .rec_ack_valid_i     (rec_ack_valid),
      .rec_ack_i           (rec_ack),
      .client_busy_i       (client_busy),
      .rec_pending_i       (rec_pending),
      .irq_o               (irq_o)
  );

  // descriptor decode
  kc_chol_desc u_desc (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .beat_i   (parse_beat),
      .check_o  (parse_check),
      .payload_o(parse_payload)
  );

  for (genvar c = 0; c < NumClients; c++) begin : gen_desc
    assign desc[c] = kc_job_desc_t'(desc_entry[c]);
  end

  // job scheduler
  kc_sched u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .desc_valid_i     (desc_valid),
      .desc_i           (desc),
      .desc_pop_o       (desc_pop),
      .load_req_valid_o (load_req_valid),
      .load_req_o       (load_req),
      .load_req_ready_i (load_req_ready),
      .load_done_valid_i(load_done_valid),
      .load_done_i      (load_done),
      .xfer_req_valid_o (xfer_req_valid),
      .xfer_req_o       (xfer_req),
      .xfer_req_ready_i (xfer_req_ready),
      .xfer_done_valid_i(xfer_done_valid),
      .xfer_done_frame_i(xfer_done_frame),
      .slot_done_valid_i(slot_done_valid),
      .slot_done_i      (slot_done),
      .wr_done_valid_i  (wr_done_valid),
      .wr_done_i        (wr_done),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_o        (rec_req),
      .rec_req_ready_i  (rec_req_ready),
      .client_busy_o    (client_busy)
  );

  // dma
  kc_dma u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .desc_rd_req_valid_i (desc_rd_req_valid),
      .desc_rd_req_i       (desc_rd_req),
      .desc_rd_req_ready_o (desc_rd_req_ready),
      .desc_rd_drop_o      (desc_rd_drop),
      .desc_rd_beat_valid_o(desc_rd_beat_valid),
      .desc_rd_beat_o      (desc_rd_beat),
      .load_req_valid_i    (load_req_valid),
      .load_req_i          (load_req),
      .load_req_ready_o    (load_req_ready),
      .load_done_valid_o   (load_done_valid),
      .load_done_o         (load_done),
      .xfer_req_valid_i    (xfer_req_valid),
      .xfer_req_i          (xfer_req),
      .xfer_req_ready_o    (xfer_req_ready),
      .xfer_done_valid_o   (xfer_done_valid),
      .xfer_done_frame_o   (xfer_done_frame),
      .xfer_wr_valid_o     (xfer_wr_valid),
      .xfer_wr_o           (xfer_wr),
      .slot_start_valid_o  (slot_start_valid),
      .slot_start_o        (slot_start),
      .slot_start_ready_i  (slot_start_ready),
      .wb_valid_i          (wb_valid),
      .wb_i                (wb),
      .wb_ready_o          (wb_ready),
      .wr_done_valid_o     (wr_done_valid),
      .wr_done_o           (wr_done),
      .rec_req_valid_i     (rec_req_valid),
      .rec_req_i           (rec_req),
      .rec_req_ready_o     (rec_req_ready),
      .rec_ack_valid_o     (rec_ack_valid),
      .rec_ack_o           (rec_ack),
      .rec_pending_o       (rec_pending),
      .m_axi_awid_o        (m_axi_awid_o),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_awsize_o      (m_axi_awsize_o),
      .m_axi_awburst_o     (m_axi_awburst_o),
      .m_axi_awlock_o      (m_axi_awlock_o),
      .m_axi_awcache_o     (m_axi_awcache_o),
      .m_axi_awprot_o      (m_axi_awprot_o),
      .m_axi_awqos_o       (m_axi_awqos_o),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_bid_i         (m_axi_bid_i),
      .m_axi_bresp_i       (m_axi_bresp_i),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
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

  // slot store
  kc_slot_store u_slot_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rd_valid_i      (rd_valid),
      .rd_slot_i       (rd_slot),
      .rd_rows_o       (rd_rows),
      .xfer_wr_valid_i (xfer_wr_valid),
      .xfer_wr_i       (xfer_wr),
      .res_wr_valid_i  (res_wr_valid),
      .res_wr_i        (res_wr),
      .recip_wr_valid_i(recip_wr_valid),
      .recip_wr_i      (recip_wr),
      .recip_rd_valid_i(recip_rd_valid),
      .recip_rd_slot_i (recip_rd_slot),
      .recip_rd_o      (recip_rd),
      .step_rd_valid_i (step_rd_valid),
      .step_rd_slot_i  (step_rd_slot),
      .step_rd_idx_i   (step_rd_idx),
      .step_rd_o       (step_rd)
  );

  // sequencer
  kc_seq #(
      .NumDotUnits(NumDotUnits)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .slot_start_valid_i(slot_start_valid),
      .slot_start_i      (slot_start),
      .slot_start_ready_o(slot_start_ready),
      .rd_valid_o        (rd_valid),
      .rd_slot_o         (rd_slot),
      .rd_rows_i         (rd_rows),
      .issue_valid_o     (issue_valid),
      .issue_o           (issue),
      .res_ready_valid_i (res_ready_valid),
      .res_ready_i       (res_ready),
      .pivot_valid_i     (pivot_valid),
      .pivot_i           (pivot),
      .root_req_valid_o  (root_req_valid),
      .root_req_o        (root_req),
      .root_valid_i      (root_valid),
      .root_i            (root),
      .scale_valid_o     (scale_valid),
      .scale_o           (scale),
      .col_done_valid_i  (col_done_valid),
      .col_done_i        (col_done),
      .recip_wr_valid_o  (recip_wr_valid),
      .recip_wr_o        (recip_wr),
      .recip_rd_valid_o  (recip_rd_valid),
      .recip_rd_slot_o   (recip_rd_slot),
      .recip_rd_i        (recip_rd),
      .step_rd_valid_o   (step_rd_valid),
      .step_rd_slot_o    (step_rd_slot),
      .step_rd_idx_o     (step_rd_idx),
      .step_rd_i         (step_rd),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb),
      .wb_ready_i        (wb_ready),
      .slot_done_valid_o (slot_done_valid),
      .slot_done_o       (slot_done)
  );

  // dot-product array
  kc_dot_array #(
      .NumDotUnits(NumDotUnits)
  ) u_dot_array (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .issue_valid_i    (issue_valid),
      .issue_i          (issue),
      .rows_i           (rd_rows),
      .res_ready_valid_o(res_ready_valid),
      .res_ready_o      (res_ready),
      .scale_valid_i    (scale_valid),
      .scale_i          (scale),
      .res_wr_valid_o   (res_wr_valid),
      .res_wr_o         (res_wr),
      .col_done_valid_o (col_done_valid),
      .col_done_o       (col_done),
      .pivot_valid_o    (pivot_valid),
      .pivot_o          (pivot)
  );

  // reciprocal square root
  kc_rsqrt u_rsqrt (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (root_req_valid),
      .in_i       (root_req),
      .out_valid_o(root_valid),
      .out_o      (root)
  );

  // block invariants seen at the unit boundaries
  `KC_ASSERT(chol_store_ports_apart_a,
             xfer_wr_valid && res_wr_valid |-> xfer_wr.slot != res_wr.slot)
  `KC_ASSERT(chol_issue_follows_read_a, issue_valid |-> $past(rd_valid) && $past(rd_slot)
                                        == issue.slot)
  `KC_ASSERT(
      chol_start_not_computing_a,
      slot_start_valid && slot_start_ready |-> !(res_wr_valid && res_wr.slot == slot_start.slot))
  `KC_ASSERT_KNOWN(chol_axi_valid_known_a, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o})
  `KC_ASSERT_KNOWN(chol_axi_ready_known_a, {m_axi_bready_o, m_axi_rready_o})
  `KC_ASSERT_KNOWN(chol_apb_known_a, {pready_o, irq_o})

`ifndef SYNTHESIS
  // ports stay quiet until the synchronized reset releases
  chol_quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_n |-> !(pready_o || m_axi_awvalid_o || m_axi_wvalid_o ||
                   m_axi_arvalid_o || m_axi_bready_o || m_axi_rready_o || (|irq_o)))
  else $error("%m: port active in reset");
`endif

endmodule

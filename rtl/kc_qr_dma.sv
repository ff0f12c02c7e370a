`include "kc_assert.svh"

module kc_qr_dma
  import kc_pkg::*;
  import kc_qr_pkg::*;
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
    // jobs and reads
    input  logic                              bind_valid_i,
    input  kc_qr_bind_t                       bind_i,
    output logic                              scan_valid_o,
    output kc_qr_scan_t                       scan_o,
    output logic                              landed_valid_o,
    output kc_qr_landed_t                     landed_o,
    output logic                              rd_err_valid_o,
    output logic             [     SlotW-1:0] rd_err_slot_o,
    output logic                              rd_done_valid_o,
    output kc_qr_rd_done_t                    rd_done_o,
    // landing reads
    input  logic             [ QrPipeDepth:1] pipe_valid_i,
    input  kc_qr_issue_t     [ QrPipeDepth:1] pipe_i,
    output logic             [     DataW-1:0] land_data_o,
    // data writes
    input  logic                              beat_valid_i,
    input  kc_qr_beat_t                       beat_i,
    output logic                              wb_credit_o,
    output logic                              wr_done_valid_o,
    output kc_qr_wr_done_t                    wr_done_o,
    // records
    input  logic                              rec_req_valid_i,
    input  kc_qr_rec_req_t                    rec_req_i,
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

  logic land_valid;
  logic sum_valid;
  logic [SlotW-1:0] row_slot;
  logic [QrRowIdxW-1:0] row_index;
  logic rready;
  logic skid_valid;
  logic [SlotW-1:0] skid_slot;
  logic move_valid;
  logic [SlotW-1:0] move_slot;
  logic [QrEntryW-1:0] move_entry;

  // read contexts and slots
  kc_qr_dma_rd u_rd (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .desc_rd_req_valid_i (desc_rd_req_valid_i),
      .desc_rd_req_i       (desc_rd_req_i),
      .desc_rd_req_ready_o (desc_rd_req_ready_o),
      .desc_rd_drop_o      (desc_rd_drop_o),
      .desc_rd_beat_valid_o(desc_rd_beat_valid_o),
      .desc_rd_beat_o      (desc_rd_beat_o),
      .bind_valid_i        (bind_valid_i),
      .bind_i              (bind_i),
      .scan_valid_i        (scan_valid_o),
      .scan_slot_i         (scan_o.slot),
      .move_valid_i        (move_valid),
      .move_slot_i         (move_slot),
      .move_entry_i        (move_entry),
      .skid_valid_i        (skid_valid),
      .skid_slot_i         (skid_slot),
      .rd_err_valid_o      (rd_err_valid_o),
      .rd_err_slot_o       (rd_err_slot_o),
      .rd_done_valid_o     (rd_done_valid_o),
      .rd_done_o           (rd_done_o),
      .land_valid_o        (land_valid),
      .sum_valid_o         (sum_valid),
      .row_slot_o          (row_slot),
      .row_index_o         (row_index),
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
      .rready_i            (rready)
  );

  assign m_axi_rready_o = rready;

  // column sums and shift
  kc_qr_dma_scan u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bind_valid_i(bind_valid_i),
      .bind_i      (bind_i),
      .sum_valid_i (sum_valid),
      .sum_slot_i  (row_slot),
      .sum_data_i  (m_axi_rdata_i),
      .scan_valid_o(scan_valid_o),
      .scan_o      (scan_o)
  );

  // landing buffer
  kc_qr_dma_land u_land (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bind_valid_i  (bind_valid_i),
      .bind_i        (bind_i),
      .pipe_valid_i  (pipe_valid_i),
      .pipe_i        (pipe_i),
      .row_valid_i   (land_valid),
      .row_slot_i    (row_slot),
      .row_index_i   (row_index),
      .row_data_i    (m_axi_rdata_i),
      .rready_o      (rready),
      .skid_valid_o  (skid_valid),
      .skid_slot_o   (skid_slot),
      .move_valid_o  (move_valid),
      .move_slot_o   (move_slot),
      .move_entry_o  (move_entry),
      .landed_valid_o(landed_valid_o),
      .landed_o      (landed_o),
      .land_data_o   (land_data_o)
  );

  // data writes and records
  kc_qr_dma_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .bind_valid_i   (bind_valid_i),
      .bind_i         (bind_i),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .wb_credit_o    (wb_credit_o),
      .wr_done_valid_o(wr_done_valid_o),
      .wr_done_o      (wr_done_o),
      .rec_req_valid_i(rec_req_valid_i),
      .rec_req_i      (rec_req_i),
      .rec_req_ready_o(rec_req_ready_o),
      .rec_ack_valid_o(rec_ack_valid_o),
      .rec_ack_o      (rec_ack_o),
      .rec_pending_o  (rec_pending_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

`ifndef SYNTHESIS
  // jobs from bind to their last data beat, or to the end of reads that failed
  logic [NumSlots-1:0] job_open_q;
  logic [NumSlots-1:0][ClientW-1:0] job_client_q;
  logic [NumClients-1:0] job_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q   <= '0;
      job_client_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (bind_valid_i && bind_i.slot == SlotW'(s)) begin
          job_open_q[s]   <= 1'b1;
          job_client_q[s] <= bind_i.client;
        end else if ((beat_valid_i && beat_i.last && beat_i.slot == SlotW'(s)) ||
                     (rd_done_valid_o && rd_done_o.err && rd_done_o.slot == SlotW'(s))) begin
          job_open_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    job_held = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (job_open_q[s]) job_held[job_client_q[s]] = 1'b1;
    end
  end

  // the addresses of a job come from ranges checked before its bind
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    `KC_ASSERT(job_window_held_a, job_held[c] |=> $stable({cfg_i[c].win_base, cfg_i[c].win_limit}))
  end

  // no transfer is offered or accepted while the block is in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !(m_axi_arvalid_o || m_axi_awvalid_o ||
                                                   m_axi_wvalid_o || m_axi_rready_o ||
                                                   m_axi_bready_o))
  else $error("%m: reset_quiet_a");
`endif

  // the subordinate holds its beats and responses until taken
  `KC_ASSERT(r_stable_a, m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable
                         ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}))
  `KC_ASSERT(b_stable_a, m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable
                         ({m_axi_bid_i, m_axi_bresp_i}))

  `KC_ASSERT(pipe_known_a, pipe_valid_i[1] |-> !$isunknown(pipe_i[1]))
  `KC_ASSERT(beat_known_a, beat_valid_i |-> !$isunknown({beat_i.slot, beat_i.index, beat_i.last}))
  `KC_ASSERT(bind_known_a, bind_valid_i |-> !$isunknown(bind_i))
  `KC_ASSERT_KNOWN(landed_valid_known_a, landed_valid_o)
  `KC_ASSERT_KNOWN(scan_valid_known_a, scan_valid_o)

endmodule

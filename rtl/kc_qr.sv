`include "kc_assert.svh"

module kc_qr
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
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

  // client settings and queues
  kc_client_cfg_t [NumClients-1:0] cfg;
  logic [DescBeatW-1:0] parse_beat;
  kc_desc_check_t parse_check;
  logic [QrPayloadW-1:0] parse_payload;
  logic [NumClients-1:0] desc_valid;
  logic [NumClients-1:0][DescHeadW+QrPayloadW-1:0] desc_entry;
  kc_qr_job_desc_t [NumClients-1:0] desc;
  logic [NumClients-1:0] desc_pop;

  // descriptor fetch
  logic desc_rd_req_valid;
  kc_desc_rd_req_t desc_rd_req;
  logic desc_rd_req_ready;
  logic [NumClients-1:0] desc_rd_drop;
  logic desc_rd_beat_valid;
  kc_desc_rd_beat_t desc_rd_beat;

  // jobs
  logic bind_valid;
  kc_qr_bind_t bind_job;
  logic scan_valid;
  kc_qr_scan_t scan;
  logic landed_valid;
  kc_qr_landed_t landed;
  logic rd_err_valid;
  logic [SlotW-1:0] rd_err_slot;
  logic rd_done_valid;
  kc_qr_rd_done_t rd_done;
  logic job_end_valid;
  kc_qr_job_end_t job_end;

  // compute pipeline
  logic issue_valid;
  kc_qr_issue_t issue;
  logic [QrPipeDepth:1] pipe_valid;
  kc_qr_issue_t [QrPipeDepth:1] pipe;
  logic signed [QrElemW-1:0] diag;
  logic signed [QrElemW-1:0] ctx_elem;
  logic [QrResW-1:0] res_sum;
  logic gen_valid;
  kc_qr_gen_t gen;
  kc_qr_cs_t [QrNumLanes-1:0] lane_cs;
  kc_qr_row_t rrow;
  kc_qr_fmt_t fmt;
  kc_qr_recip_t recip;
  logic [DataW-1:0] land_data;
  logic rrow_wr_valid;
  kc_qr_rrow_wr_t rrow_wr;
  logic res_add_valid;
  kc_qr_res_add_t res_add;
  logic ctx_wb_valid;
  kc_qr_ctx_wb_t ctx_wb;
  logic rank_req_valid;
  kc_qr_rank_req_t rank_req;
  logic [QrMaxCols-1:0] rank_le;
  logic exp_valid;
  kc_qr_exp_t exp_result;
  logic back_done_valid;
  kc_qr_back_done_t back_done;

  // data beats and completion
  logic rot_beat_valid;
  kc_qr_beat_t rot_beat;
  logic back_beat_valid;
  kc_qr_beat_t back_beat;
  logic beat_valid;
  kc_qr_beat_t beat;
  logic wb_credit;
  logic wr_done_valid;
  kc_qr_wr_done_t wr_done;
  logic rec_req_valid;
  kc_qr_rec_req_t rec_req;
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
      .PayloadW   (QrPayloadW),
      .BlockId    (QrBlockIdValue),
      .ConfigValue(QrConfigValue)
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

  kc_qr_desc u_desc (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .beat_i   (parse_beat),
      .check_o  (parse_check),
      .payload_o(parse_payload)
  );

  for (genvar c = 0; c < NumClients; c++) begin : gen_desc
    assign desc[c] = kc_qr_job_desc_t'(desc_entry[c]);
  end

  // job scheduler
  kc_qr_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .desc_pop_o     (desc_pop),
      .bind_valid_o   (bind_valid),
      .bind_o         (bind_job),
      .job_end_valid_i(job_end_valid),
      .job_end_i      (job_end),
      .wr_done_valid_i(wr_done_valid),
      .wr_done_i      (wr_done),
      .rec_req_valid_o(rec_req_valid),
      .rec_req_o      (rec_req),
      .rec_req_ready_i(rec_req_ready),
      .rec_ack_valid_i(rec_ack_valid),
      .rec_ack_i      (rec_ack),
      .client_busy_o  (client_busy)
  );

  // dma
  kc_qr_dma u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .desc_rd_req_valid_i (desc_rd_req_valid),
      .desc_rd_req_i       (desc_rd_req),
      .desc_rd_req_ready_o (desc_rd_req_ready),
      .desc_rd_drop_o      (desc_rd_drop),
      .desc_rd_beat_valid_o(desc_rd_beat_valid),
      .desc_rd_beat_o      (desc_rd_beat),
      .bind_valid_i        (bind_valid),
      .bind_i              (bind_job),
      .scan_valid_o        (scan_valid),
      .scan_o              (scan),
      .landed_valid_o      (landed_valid),
      .landed_o            (landed),
      .rd_err_valid_o      (rd_err_valid),
      .rd_err_slot_o       (rd_err_slot),
      .rd_done_valid_o     (rd_done_valid),
      .rd_done_o           (rd_done),
      .pipe_valid_i        (pipe_valid),
      .pipe_i              (pipe),
      .land_data_o         (land_data),
      .beat_valid_i        (beat_valid),
      .beat_i              (beat),
      .wb_credit_o         (wb_credit),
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

  // sequencer
  kc_qr_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .bind_valid_i     (bind_valid),
      .bind_i           (bind_job),
      .scan_valid_i     (scan_valid),
      .scan_i           (scan),
      .landed_valid_i   (landed_valid),
      .landed_i         (landed),
      .rd_err_valid_i   (rd_err_valid),
      .rd_err_slot_i    (rd_err_slot),
      .rd_done_valid_i  (rd_done_valid),
      .rd_done_i        (rd_done),
      .issue_valid_o    (issue_valid),
      .issue_o          (issue),
      .pipe_valid_o     (pipe_valid),
      .pipe_o           (pipe),
      .ctx_wb_valid_i   (ctx_wb_valid),
      .ctx_wb_i         (ctx_wb),
      .rank_req_valid_o (rank_req_valid),
      .rank_req_o       (rank_req),
      .rank_le_i        (rank_le),
      .exp_valid_i      (exp_valid),
      .exp_i            (exp_result),
      .back_done_valid_i(back_done_valid),
      .back_done_i      (back_done),
      .beat_valid_i     (beat_valid),
      .beat_i           (beat),
      .wb_credit_i      (wb_credit),
      .job_end_valid_o  (job_end_valid),
      .job_end_o        (job_end)
  );

  // rotation generator
  kc_qr_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .pipe_valid_i(pipe_valid),
      .pipe_i      (pipe),
      .diag_i      (diag),
      .ctx_elem_i  (ctx_elem),
      .res_sum_i   (res_sum),
      .gen_valid_o (gen_valid),
      .gen_o       (gen),
      .lane_cs_o   (lane_cs)
  );

  // rotation array
  kc_qr_rot u_rot (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .issue_valid_i  (issue_valid),
      .issue_i        (issue),
      .pipe_valid_i   (pipe_valid),
      .pipe_i         (pipe),
      .ctx_elem_o     (ctx_elem),
      .land_data_i    (land_data),
      .gen_valid_i    (gen_valid),
      .gen_i          (gen),
      .lane_cs_i      (lane_cs),
      .rrow_i         (rrow),
      .fmt_i          (fmt),
      .rrow_wr_valid_o(rrow_wr_valid),
      .rrow_wr_o      (rrow_wr),
      .res_add_valid_o(res_add_valid),
      .res_add_o      (res_add),
      .ctx_wb_valid_o (ctx_wb_valid),
      .ctx_wb_o       (ctx_wb),
      .beat_valid_o   (rot_beat_valid),
      .beat_o         (rot_beat)
  );

  // r store
  kc_qr_rstore u_rstore (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .bind_valid_i    (bind_valid),
      .bind_i          (bind_job),
      .issue_valid_i   (issue_valid),
      .issue_i         (issue),
      .pipe_valid_i    (pipe_valid),
      .pipe_i          (pipe),
      .diag_o          (diag),
      .res_sum_o       (res_sum),
      .rrow_o          (rrow),
      .fmt_o           (fmt),
      .recip_o         (recip),
      .rrow_wr_valid_i (rrow_wr_valid),
      .rrow_wr_i       (rrow_wr),
      .res_add_valid_i (res_add_valid),
      .res_add_i       (res_add),
      .gen_valid_i     (gen_valid),
      .gen_i           (gen),
      .rank_req_valid_i(rank_req_valid),
      .rank_req_i      (rank_req),
      .rank_le_o       (rank_le),
      .exp_valid_o     (exp_valid),
      .exp_o           (exp_result)
  );

  // back substitution
  kc_qr_back u_back (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .bind_valid_i     (bind_valid),
      .bind_i           (bind_job),
      .pipe_valid_i     (pipe_valid),
      .pipe_i           (pipe),
      .rrow_i           (rrow),
      .recip_i          (recip),
      .fmt_i            (fmt),
      .back_done_valid_o(back_done_valid),
      .back_done_o      (back_done),
      .beat_valid_o     (back_beat_valid),
      .beat_o           (back_beat)
  );

  // data beats
  assign beat_valid = rot_beat_valid || back_beat_valid;
  assign beat = back_beat_valid ? back_beat : rot_beat;

  `KC_ASSERT(qr_one_beat_a, !(rot_beat_valid && back_beat_valid))
  `KC_ASSERT(
      qr_quiet_in_reset_a,
      !rst_n |-> !pready_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o && !m_axi_bready_o && !m_axi_rready_o && irq_o == '0)

endmodule

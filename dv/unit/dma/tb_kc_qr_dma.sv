module tb_kc_qr_dma;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int NumJobs = 400;
  localparam int NumRecords = 400;
  localparam int NumDescReads = 120;
  localparam int Timeout = 400000;
  localparam int WriteWatchdog = 2000;
  localparam int JoinedPhase = 1024;
  localparam int LineShift = 5;
  localparam logic [AddrW-1:0] WindowSize = 32'h0080_0000;
  localparam int JobRegion = 'h1000;
  localparam int WindowMargin = 'h1000;
  localparam int HoldAtLimit = 64;
  localparam int HoldOthers = 8;
  localparam int HoldTimeout = 5000;

  typedef logic [AddrW-LineShift-1:0] line_t;

  // job kinds
  typedef enum int {
    JobNormal,
    JobReadError
  } job_kind_e;

  typedef struct {
    job_kind_e kind;
    int slot;
    int tag;
    int client;
    int rows;
    int cols;
    bit with_x;
    logic [AddrW-1:0] a_addr;
    logic [AddrW-1:0] r_addr;
    logic [AddrW-1:0] x_addr;
    int shift;
    bit read_err;
    bit scan_expected;
    bit write_err;
    int writes_open;
  } job_t;

  typedef struct {
    int job;
    logic [AddrW-1:0] addr;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
  } data_write_t;

  typedef struct {
    int client;
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] data;
    bit answered;
    bit b_err;
  } record_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t line;
    int last_beat;
    int beat;
  } burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } aw_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } w_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    int job;
    int serial;
  } b_t;

  typedef struct {
    int client;
    logic [AddrW-1:0] addr;
    int len;
  } desc_t;

  typedef struct {
    int due;
    int job;
    int row;
  } move_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk_i = ~clk_i;

  // dut ports
  kc_client_cfg_t [NumClients-1:0] cfg;
  logic desc_rd_req_valid;
  kc_desc_rd_req_t desc_rd_req;
  logic desc_rd_req_ready;
  logic [NumClients-1:0] desc_rd_drop;
  logic desc_rd_beat_valid;
  kc_desc_rd_beat_t desc_rd_beat;
  logic bind_valid;
  kc_qr_bind_t bind_data;
  logic scan_valid;
  kc_qr_scan_t scan;
  logic landed_valid;
  kc_qr_landed_t landed;
  logic rd_err_valid;
  logic [SlotW-1:0] rd_err_slot;
  logic rd_done_valid;
  kc_qr_rd_done_t rd_done;
  logic issue_valid;
  kc_qr_issue_t issue;
  logic [DataW-1:0] land_data;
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
  logic [NumClients-1:0] rec_pending;
  logic [AxiIdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [AxiLenW-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [AxiLenW-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic [QrPipeDepth:1] pipe_valid;
  kc_qr_issue_t [QrPipeDepth:1] pipe;

  kc_qr_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid),
      .issue_i      (issue),
      .pipe_valid_o (pipe_valid),
      .pipe_o       (pipe)
  );

  kc_qr_dma dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .desc_rd_req_valid_i (desc_rd_req_valid),
      .desc_rd_req_i       (desc_rd_req),
      .desc_rd_req_ready_o (desc_rd_req_ready),
      .desc_rd_drop_o      (desc_rd_drop),
      .desc_rd_beat_valid_o(desc_rd_beat_valid),
      .desc_rd_beat_o      (desc_rd_beat),
      .bind_valid_i        (bind_valid),
      .bind_i              (bind_data),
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
      .m_axi_awid_o        (awid),
      .m_axi_awaddr_o      (awaddr),
      .m_axi_awlen_o       (awlen),
      .m_axi_awsize_o      (awsize),
      .m_axi_awburst_o     (awburst),
      .m_axi_awlock_o      (awlock),
      .m_axi_awcache_o     (awcache),
      .m_axi_awprot_o      (awprot),
      .m_axi_awqos_o       (awqos),
      .m_axi_awvalid_o     (awvalid),
      .m_axi_awready_i     (awready),
      .m_axi_wdata_o       (wdata),
      .m_axi_wstrb_o       (wstrb),
      .m_axi_wlast_o       (wlast),
      .m_axi_wvalid_o      (wvalid),
      .m_axi_wready_i      (wready),
      .m_axi_bid_i         (bid),
      .m_axi_bresp_i       (bresp),
      .m_axi_bvalid_i      (bvalid),
      .m_axi_bready_o      (bready),
      .m_axi_arid_o        (arid),
      .m_axi_araddr_o      (araddr),
      .m_axi_arlen_o       (arlen),
      .m_axi_arsize_o      (arsize),
      .m_axi_arburst_o     (arburst),
      .m_axi_arlock_o      (arlock),
      .m_axi_arcache_o     (arcache),
      .m_axi_arprot_o      (arprot),
      .m_axi_arqos_o       (arqos),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (arready),
      .m_axi_rid_i         (rid),
      .m_axi_rdata_i       (rdata),
      .m_axi_rresp_i       (rresp),
      .m_axi_rlast_i       (rlast),
      .m_axi_rvalid_i      (rvalid),
      .m_axi_rready_o      (rready)
  );

  // helpers
  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [AddrW-1:0] window_base(input int client);
    return 32'h1000_0000 + AddrW'(client) * 32'h0100_0000;
  endfunction

  function automatic logic [AddrW-1:0] window_limit(input int client);
    return window_base(client) + WindowSize;
  endfunction

  function automatic bit inside_window(input int client, input logic [AddrW-1:0] addr,
                                       input int bytes);
    longint last = longint'(addr) + bytes;
    return addr >= window_base(client) && last <= longint'(window_limit(client));
  endfunction

  function automatic int bit_length(input longint unsigned value);
    return $clog2(value + 1);
  endfunction

  function automatic logic [DataW-1:0] hashed_line(input line_t line);
    logic [DataW-1:0] value;
    logic [31:0] state = 32'h9e37_79b9 ^ 32'(line);
    for (int w = 0; w < DataW / 32; w++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      value[w*32+:32] = state ^ (state >> 13);
    end
    return value;
  endfunction

  function automatic logic [DataW-1:0] strobe_mask(input logic [StrbW-1:0] strb);
    logic [DataW-1:0] mask;
    for (int b = 0; b < StrbW; b++) mask[b*8+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic signed [AW-1:0] element(input logic [DataW-1:0] data, input int k);
    return data[k*AW+:AW];
  endfunction

  // memory, with rows written by the test and every other line hashed
  logic [DataW-1:0] mem[line_t];

  function automatic logic [DataW-1:0] read_line(input line_t line);
    if (mem.exists(line)) return mem[line];
    return hashed_line(line);
  endfunction

  // jobs
  job_t jobs[NumJobs];

  function automatic int random_value(input int width);
    longint span = longint'(1) << width;
    return int'(longint'($urandom) % span - span / 2);
  endfunction

  task automatic make_job(input int index);
    job_t job;
    int scale;
    int b_scale;
    bit full_scale;
    int pick;
    logic [AddrW-1:0] region;
    longint sums[QrElems];
    longint biggest;
    int length;

    pick = $urandom_range(0, 99);
    job.kind = (pick < 8) ? JobReadError : JobNormal;
    job.client = $urandom_range(0, NumClients - 1);
    pick = $urandom_range(0, 9);
    job.rows = (pick == 0) ? 1 : (pick == 1) ? 16 : (pick == 2) ? 17 : (pick == 3) ? 64 :
        $urandom_range(1, QrMaxRows);
    job.cols = $urandom_range(1, QrMaxCols);
    full_scale = job.kind == JobNormal && $urandom_range(0, 60) == 0;
    if (full_scale) job.rows = QrMaxRows;
    job.with_x = $urandom_range(0, 1);
    region = window_base(job.client) + AddrW'((index + 1) * JobRegion);
    job.a_addr = region + AddrW'($urandom_range(0, 7) * BeatBytes);
    job.r_addr = region + 32'h0a00;
    job.x_addr = region + 32'h0c00;
    job.read_err = job.kind == JobReadError;
    job.scan_expected = !job.read_err;
    job.write_err = 1'b0;
    job.writes_open = 0;
    job.slot = -1;
    job.tag = -1;

    // rows of [A | b], elements n to 14 are noise
    scale = $urandom_range(1, AW);
    b_scale = $urandom_range(1, AW);

    foreach (sums[k]) sums[k] = 0;
    for (int i = 0; i < job.rows; i++) begin
      logic [DataW-1:0] row;
      automatic bit zero_row = $urandom_range(0, 9) == 0;
      row = hashed_line(line_t'(job.a_addr >> LineShift) + line_t'(i) + line_t'(index));
      for (int k = 0; k < job.cols; k++) begin
        automatic int value = (zero_row || $urandom_range(0, 6) == 0) ? 0 : random_value(scale);
        if (scale == AW && $urandom_range(0, 30) == 0) value = -32768;
        row[k*AW+:AW] = AW'(value);
      end
      row[QrBElemOut*AW+:AW] = AW'(($urandom_range(0, 5) == 0) ? 0 : random_value(b_scale));

      // every element at -32768 gives the largest sums the accumulators hold
      if (full_scale) begin
        for (int k = 0; k < job.cols; k++) row[k*AW+:AW] = 16'h8000;
        row[QrBElemOut*AW+:AW] = 16'h8000;
      end
      mem[line_t'(job.a_addr>>LineShift)+line_t'(i)] = row;
      for (int k = 0; k < job.cols; k++) begin
        sums[k] += longint'(element(row, k)) * longint'(element(row, k));
      end
      sums[QrBElem] += longint'(element(row, QrBElemOut)) * longint'(element(row, QrBElemOut));
    end
    biggest = 0;
    foreach (sums[k]) if (sums[k] > biggest) biggest = sums[k];
    length = bit_length(biggest);
    job.shift = ((52 - length) >> 1) > 25 ? 25 : (52 - length) >> 1;
    jobs[index] = job;
  endtask

  // the poisoned line of a read-error job fails on the given read of that line
  int poison_pass[line_t];
  int line_reads [line_t];

  // configuration
  initial begin
    for (int c = 0; c < NumClients; c++) begin
      cfg[c] = '0;
      cfg[c].enable = 1'b1;
      cfg[c].win_base = window_base(c);
      cfg[c].win_limit = window_limit(c);
      cfg[c].weight = 4'd1;
      cfg[c].ring_base = window_base(c) + 32'h0040_0000;
    end
  end

  // sequencer model, one slot per job
  typedef enum int {
    SlotFree,
    SlotReading,
    SlotWriting
  } slot_state_e;

  slot_state_e slot_state[NumSlots];
  int slot_job[NumSlots];
  int slot_free_at[NumSlots];
  int slot_land_count[NumSlots][QrLandEntries];
  bit slot_landed[NumSlots][QrMaxRows];
  int slot_next_move[NumSlots];
  int slot_moves_open[NumSlots];
  bit slot_scan_seen[NumSlots];
  bit slot_err_seen[NumSlots];
  bit slot_done_seen[NumSlots];
  int slot_landed_at[NumSlots];
  int slot_scan_at[NumSlots];
  int slot_next_beat[NumSlots];
  int slot_reads_after_err[NumSlots];
  bit tag_busy[QrNumTags];
  int next_job = 0;
  int jobs_ended = 0;
  int jobs_open[NumClients];
  int credits = QrWbCredits;
  move_t moves[$];
  int wr_done_order[$];
  data_write_t data_writes[$];
  int land_checks = 0;
  int landed_seen = 0;
  int scans_checked = 0;
  int wr_done_seen = 0;
  int data_writes_seen = 0;

  // next issue and beat
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bind_valid  <= 1'b0;
      issue_valid <= 1'b0;
      beat_valid  <= 1'b0;
    end else begin
      bind_valid  <= 1'b0;
      issue_valid <= 1'b0;
      beat_valid  <= 1'b0;

      // bind a job to a free slot
      begin
        automatic int free_slots[$];
        automatic int free_tags [$];
        for (int s = 0; s < NumSlots; s++) begin
          if (slot_state[s] == SlotFree && slot_free_at[s] <= cycle) free_slots.push_back(s);
        end
        for (int t = 0; t < QrNumTags; t++) if (!tag_busy[t]) free_tags.push_back(t);
        if (next_job < NumJobs && free_slots.size() != 0 && free_tags.size() != 0 &&
            $urandom_range(0, 3) != 0) begin
          automatic int   s = free_slots[$urandom_range(0, free_slots.size()-1)];
          automatic job_t job = jobs[next_job];
          job.slot = s;
          job.tag = free_tags[$urandom_range(0, free_tags.size()-1)];
          jobs[next_job] = job;
          jobs_open[job.client]++;
          slot_state[s] = SlotReading;
          slot_job[s]   = next_job;
          for (int e = 0; e < QrLandEntries; e++) slot_land_count[s][e] = 0;
          for (int r = 0; r < QrMaxRows; r++) slot_landed[s][r] = 1'b0;
          slot_next_move[s] = 0;
          slot_moves_open[s] = 0;
          slot_scan_seen[s] = 1'b0;
          slot_err_seen[s] = 1'b0;
          slot_done_seen[s] = 1'b0;
          slot_landed_at[s] = 0;
          slot_scan_at[s] = 0;
          slot_next_beat[s] = 0;
          slot_reads_after_err[s] = 0;
          tag_busy[job.tag] = 1'b1;
          if (job.kind == JobReadError) begin
            automatic int row = $urandom_range(0, job.rows - 1);
            automatic line_t line = line_t'(job.a_addr >> LineShift) + line_t'(row);
            poison_pass[line] = (row >= QrLandEntries && $urandom_range(0, 1)) ? 2 : 1;
            line_reads[line]  = 0;
            // a row that fails on its second read leaves the scan whole
            job.scan_expected = poison_pass[line] == 2;
          end
          jobs[next_job] = job;
          bind_valid <= 1'b1;
          bind_data <= '{
              slot: SlotW'(s),
              tag: QrTagW'(job.tag),
              client: ClientW'(job.client),
              opcode: job.with_x ? QrOpSolve : QrOpFactor,
              rows: QrRowsW'(job.rows),
              cols: QrColsW'(job.cols),
              epsilon: '0,
              a_addr: job.a_addr,
              r_addr: job.r_addr,
              x_addr: job.x_addr
          };
          next_job++;
        end
      end

      // move the next landed row of some slot
      begin
        automatic int ready_slots[$];
        for (int s = 0; s < NumSlots; s++) begin
          automatic int j = slot_job[s];
          if (slot_state[s] == SlotReading && slot_scan_seen[s] && !slot_err_seen[s] &&
              slot_next_move[s] < jobs[j].rows && slot_landed[s][slot_next_move[s]]) begin
            ready_slots.push_back(s);
          end
        end
        if (ready_slots.size() != 0 && $urandom_range(0, 4) != 0) begin
          automatic int s = ready_slots[$urandom_range(0, ready_slots.size()-1)];
          automatic int j = slot_job[s];
          automatic int row = slot_next_move[s];
          automatic
          logic [DataW-1:0]
          data = read_line(
              line_t'(jobs[j].a_addr >> LineShift) + line_t'(row)
          );
          automatic bit zero = 1'b1;
          for (int k = 0; k < jobs[j].cols; k++) if (element(data, k) != 0) zero = 1'b0;
          issue_valid <= 1'b1;
          issue <= '0;
          issue.op <= zero ? QrZeroRow : QrMove;
          issue.slot <= SlotW'(s);
          issue.entry <= QrEntryW'(row % QrLandEntries);
          issue.shift <= QrShiftW'(jobs[j].shift);
          issue.cols <= QrColsW'(jobs[j].cols);
          moves.push_back('{due: cycle + QrBeatAt + 1, job: j, row: row});
          slot_next_move[s]++;
          slot_moves_open[s]++;
        end
      end

      // write back the next beat of some slot
      begin
        automatic int writing[$];
        for (int s = 0; s < NumSlots; s++) begin
          if (slot_state[s] == SlotWriting) writing.push_back(s);
        end
        if (credits > 0 && writing.size() != 0 && $urandom_range(0, 2) != 0) begin
          automatic int s = writing[$urandom_range(0, writing.size()-1)];
          automatic int j = slot_job[s];
          automatic int beats = jobs[j].cols + (jobs[j].with_x ? 1 : 0);
          automatic int index = slot_next_beat[s];
          automatic bit is_x = index == jobs[j].cols;
          logic [StrbW-1:0] strb;
          logic [DataW-1:0] data;
          logic [AddrW-1:0] addr;
          for (int w = 0; w < DataW / 32; w++) data[w*32+:32] = $urandom;
          strb = is_x ? StrbW'((64'd1 << (2 * jobs[j].cols)) - 1) : '1;
          addr = is_x ? jobs[j].x_addr : jobs[j].r_addr + AddrW'(index * BeatBytes);
          beat_valid <= 1'b1;
          beat <= '{
              slot: SlotW'(s),
              index: is_x ? QrColsW'(QrMaxCols) : QrColsW'(index),
              last: index == beats - 1,
              strb: strb,
              data: data,
              x_shift: '0,
              sat: 1'b0
          };
          credits--;
          data_writes.push_back('{job: j, addr: addr, strb: strb, data: data & strobe_mask(strb)});
          jobs[j].writes_open++;
          slot_next_beat[s]++;
          if (index == beats - 1) begin
            wr_done_order.push_back(j);
            slot_state[s]   = SlotFree;
            slot_free_at[s] = cycle + $urandom_range(0, 1) * $urandom_range(0, 20);
            jobs_ended++;
          end
        end
      end
    end
  end

  // sequencer checks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (wb_credit) credits++;
      if (credits > QrWbCredits) fail("more write credits than places");

      if (landed_valid) begin
        automatic int s = landed.slot;
        automatic int e = landed.entry;
        automatic int j = slot_job[s];
        automatic int row = e + QrLandEntries * slot_land_count[s][e];
        landed_seen++;
        if (slot_state[s] != SlotReading) fail($sformatf("row landed in idle slot %0d", s));
        else if (slot_err_seen[s])
          fail($sformatf("row landed after the read error of slot %0d", s));
        else if (row >= jobs[j].rows) fail($sformatf("slot %0d entry %0d landed too often", s, e));
        else begin
          automatic
          logic [DataW-1:0]
          data = read_line(
              line_t'(jobs[j].a_addr >> LineShift) + line_t'(row)
          );
          automatic logic [QrMaxCols-1:0] nonzero = '0;
          for (int k = 0; k < jobs[j].cols; k++) nonzero[k] = element(data, k) != 0;
          if (landed.nonzero !== nonzero) begin
            fail($sformatf(
                 "slot %0d row %0d nonzero %b, expected %b", s, row, landed.nonzero, nonzero));
          end
          if (row >= QrLandEntries && slot_next_move[s] <= row - QrLandEntries) begin
            fail($sformatf(
                 "slot %0d row %0d landed before row %0d moved", s, row, row - QrLandEntries));
          end
          slot_landed[s][row] = 1'b1;
          slot_landed_at[s] = cycle;
          slot_land_count[s][e]++;
        end
      end

      if (scan_valid) begin
        automatic int s = scan.slot;
        automatic int j = slot_job[s];
        scans_checked++;
        if (slot_state[s] != SlotReading || slot_scan_seen[s]) begin
          fail($sformatf("unexpected scan of slot %0d", s));
        end else if (!jobs[j].scan_expected) begin
          fail($sformatf("scan of slot %0d whose scan fails", s));
        end else if (int'(scan.shift) != jobs[j].shift) begin
          fail($sformatf("slot %0d job %0d shift %0d, expected %0d", s, j, scan.shift, jobs[j].shift
               ));
        end
        // one row may still wait in the skid buffer
        begin
          automatic int waiting = 0;
          for (int r = 0; r < jobs[j].rows && r < QrLandEntries; r++) waiting += !slot_landed[s][r];
          if (waiting > 1) fail($sformatf("scan of slot %0d with %0d rows not landed", s, waiting));
        end
        slot_scan_seen[s] = 1'b1;
        slot_scan_at[s] = cycle;
      end

      if (rd_err_valid) begin
        automatic int s = rd_err_slot;
        automatic int j = slot_job[s];
        if (slot_state[s] != SlotReading || slot_err_seen[s] || slot_done_seen[s]) begin
          fail($sformatf("unexpected read error on slot %0d", s));
        end else if (!jobs[j].read_err) begin
          fail($sformatf("read error on slot %0d job %0d without a cause", s, j));
        end
        slot_err_seen[s] = 1'b1;
      end

      if (rd_done_valid) begin
        automatic int s = rd_done.slot;
        automatic int j = slot_job[s];
        if (slot_state[s] != SlotReading || slot_done_seen[s]) begin
          fail($sformatf("unexpected read end on slot %0d", s));
        end else if (rd_done.err !== jobs[j].read_err || slot_err_seen[s] !== jobs[j].read_err)
        begin
          fail(
              $sformatf(
              "slot %0d job %0d read end err %0d, expected %0d", s, j, rd_done.err, jobs[j].read_err
              ));
        end else if (jobs[j].scan_expected && !slot_scan_seen[s]) begin
          fail($sformatf("read end of slot %0d without a scan", s));
        end else if (!jobs[j].read_err) begin
          for (int r = 0; r < jobs[j].rows; r++) begin
            if (!slot_landed[s][r]) fail($sformatf("read end of slot %0d before row %0d", s, r));
          end
        end
        slot_done_seen[s] = 1'b1;
      end

      // a slot whose rows have all landed reports the end of its reads one cycle after its last
      // landed row and two after its scan, later only while other slots report theirs
      for (int s = 0; s < NumSlots; s++) begin
        automatic int j = slot_job[s];
        automatic bit landed_all = 1'b1;
        for (int r = 0; r < jobs[j].rows; r++) if (!slot_landed[s][r]) landed_all = 1'b0;
        if (slot_state[s] == SlotReading && !slot_done_seen[s] && !jobs[j].read_err &&
            slot_scan_seen[s] && landed_all && cycle > slot_landed_at[s] &&
            cycle > slot_scan_at[s] + 1 && !rd_done_valid) begin
          fail($sformatf("slot %0d read end late", s));
        end
      end

      while (moves.size() != 0 && moves[0].due == cycle) begin
        automatic move_t move = moves.pop_front();
        automatic
        logic [DataW-1:0]
        data = read_line(
            line_t'(jobs[move.job].a_addr >> LineShift) + line_t'(move.row)
        );
        land_checks++;
        if (land_data !== data) fail($sformatf("job %0d row %0d landing data", move.job, move.row));
        slot_moves_open[jobs[move.job].slot]--;
      end

      // the end of reading, and the start of the writes
      for (int s = 0; s < NumSlots; s++) begin
        automatic int j = slot_job[s];
        if (slot_state[s] == SlotReading && slot_done_seen[s] && slot_moves_open[s] == 0) begin
          if (jobs[j].read_err) begin
            slot_state[s]   = SlotFree;
            slot_free_at[s] = cycle + 1;
            jobs_ended++;
            tag_busy[jobs[j].tag] = 1'b0;
            jobs_open[jobs[j].client]--;
          end else if (slot_next_move[s] == jobs[j].rows) begin
            slot_state[s] = SlotWriting;
          end
        end
      end

      if (wr_done_valid) begin
        wr_done_seen++;
        if (wr_done_order.size() == 0) begin
          fail("write end without a job");
        end else begin
          automatic int j = wr_done_order.pop_front();
          if (int'(wr_done.tag) != jobs[j].tag || wr_done.wr_err !== jobs[j].write_err) begin
            fail($sformatf(
                 "job %0d write end tag %0d err %0d, expected tag %0d err %0d",
                 j,
                 wr_done.tag,
                 wr_done.wr_err,
                 jobs[j].tag,
                 jobs[j].write_err
                 ));
          end
          if (jobs[j].writes_open != 0) fail($sformatf("job %0d ended with writes open", j));
          tag_busy[jobs[j].tag] = 1'b0;
          jobs_open[jobs[j].client]--;
        end
      end
    end
  end

  // read subordinate
  burst_t bursts[$];
  bit id_open[NumRdCtx];
  desc_t desc_reqs[$];
  int desc_beat_count = 0;
  int reads_seen = 0;
  int read_beats = 0;
  int interleaved = 0;
  logic [AxiIdW-1:0] last_rid;
  bit last_rlast = 1'b1;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        automatic int first = int'(araddr[7:5]);
        reads_seen++;
        if (id_open[arid]) fail($sformatf("read id %0d reused", arid));
        if (arlen > 7 || first + int'(arlen) > 7) fail("read burst crosses 256 bytes");
        if (arsize != AxiSize32 || arburst != AxiBurstIncr || araddr[4:0] != 0) begin
          fail("read burst shape");
        end
        if (arid == AxiIdW'(NumRdCtx - 1)) begin
          if (desc_reqs.size() == 0 || araddr != desc_reqs[0].addr ||
              int'(arlen) != desc_reqs[0].len) begin
            fail("descriptor read does not match the request");
          end
        end else begin
          automatic bit owned = 1'b0;
          for (int s = 0; s < NumSlots; s++) begin
            automatic int j = slot_job[s];
            automatic longint first_row = (longint'(araddr) - longint'(jobs[j].a_addr)) / BeatBytes;
            if (slot_state[s] == SlotReading && araddr >= jobs[j].a_addr &&
                first_row + arlen < jobs[j].rows) begin
              owned = 1'b1;
              if (!inside_window(jobs[j].client, araddr, (int'(arlen) + 1) * BeatBytes)) begin
                fail("read outside the owner's window");
              end
              // only the request already on the channel may follow the error
              if (slot_err_seen[s]) begin
                slot_reads_after_err[s]++;
                if (slot_reads_after_err[s] > 1)
                  fail($sformatf("read of slot %0d after its error", s));
              end
            end
          end
          if (!owned) fail($sformatf("read of %h belongs to no job", araddr));
        end
        id_open[arid] = 1'b1;
        bursts.push_back('{id: arid, line: line_t'(araddr >> LineShift), last_beat: int'(arlen),
                         beat: 0});
      end
      arready <= $urandom_range(0, 3) != 0;

      if (rvalid && rready) begin
        read_beats++;
        if (!last_rlast && rid != last_rid) interleaved++;
        last_rid   = rid;
        last_rlast = rlast;
        rvalid <= 1'b0;
      end
      if ((!rvalid || rready) && bursts.size() != 0 && $urandom_range(0, 5) != 0) begin
        automatic int pick = $urandom_range(0, bursts.size() - 1);
        automatic burst_t burst = bursts[pick];
        automatic line_t line = burst.line + line_t'(burst.beat);
        automatic logic [1:0] resp = AxiRespOkay;
        if (poison_pass.exists(line)) begin
          line_reads[line]++;
          if (line_reads[line] == poison_pass[line])
            resp = $urandom_range(0, 1) ? AxiRespSlverr : AxiRespDecerr;
        end
        if (burst.id == AxiIdW'(NumRdCtx - 1) && $urandom_range(0, 30) == 0) resp = AxiRespSlverr;
        rvalid <= 1'b1;
        rid <= burst.id;
        rdata <= read_line(line);
        rresp <= resp;
        rlast <= burst.beat == burst.last_beat;
        if (burst.beat == burst.last_beat) begin
          bursts.delete(pick);
          id_open[burst.id] = 1'b0;
        end else begin
          bursts[pick].beat++;
        end
      end
    end
  end

  // descriptor fetches
  int desc_sent = 0;
  int desc_done = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_rd_req_valid <= 1'b0;
    end else begin
      if (desc_rd_req_valid && desc_rd_req_ready) begin
        desc_reqs.push_back('{client: int'(desc_rd_req.client), addr: desc_rd_req.addr,
                            len: int'(desc_rd_req.len)});
        desc_rd_req_valid <= 1'b0;
        desc_sent++;
      end
      if ((!desc_rd_req_valid || desc_rd_req_ready) && desc_sent < NumDescReads &&
          desc_reqs.size() < 3 && $urandom_range(
              0, 20
          ) == 0) begin
        automatic int client = $urandom_range(0, NumClients - 1);
        automatic int first = $urandom_range(0, 7);
        automatic int len = $urandom_range(0, 7 - first);
        automatic
        logic [AddrW-1:0]
        addr = window_base(
            client
        ) + 32'h0060_0000 + AddrW'($urandom_range(
            0, 63
        ) * 256 + first * BeatBytes);
        desc_rd_req_valid <= 1'b1;
        desc_rd_req <= '{client: ClientW'(client), addr: addr, len: 3'(len)};
      end

      if (desc_rd_beat_valid) begin
        if (desc_reqs.size() == 0) begin
          fail("descriptor beat without a request");
        end else begin
          automatic desc_t req = desc_reqs[0];
          automatic bit last = desc_beat_count == req.len;
          if (int'(desc_rd_beat.client) != req.client || desc_rd_beat.last !== last) begin
            fail("descriptor beat client or last");
          end
          begin
            automatic
            logic [DataW-1:0]
            data = read_line(
                line_t'(req.addr >> LineShift) + line_t'(desc_beat_count)
            );
            if (desc_rd_beat.data !== data) fail("descriptor beat data");
            if (desc_rd_beat.err !== (rresp == AxiRespSlverr || rresp == AxiRespDecerr)) begin
              fail("descriptor beat error");
            end
          end
          desc_beat_count++;
          if (last) begin
            void'(desc_reqs.pop_front());
            desc_beat_count = 0;
            desc_done++;
          end
        end
      end
    end
  end

  // records, by serial number
  record_t record_info[int];
  int records[NumClients][$];
  int record_writes[NumClients][$];
  int records_sent = 0;
  int record_acks = 0;
  int record_open[NumClients];
  int record_run = 0;

  // hold phases, in which the responses to one client's records are held back
  int hold_client = -1;
  int hold_at = 0;
  int hold_cycles = 0;
  int hold_limit_cycles = 0;
  int hold_others = 0;
  int holds_full = 0;
  int holds_timed_out = 0;
  int record_peak = 0;
  int others_at_limit = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_req_valid <= 1'b0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (rec_pending[c] !== (record_open[c] != 0)) begin
          fail($sformatf("record pending of client %0d", c));
        end
      end
      if (rec_req_valid && rec_req_ready) begin
        automatic int c = rec_req.client;
        automatic
        logic [AddrW-1:0]
        addr = cfg[c].ring_base + AddrW'(int'(rec_req.ring_idx) * BeatBytes);
        record_info[records_sent] = '{
            client: c,
            addr: addr,
            data: DataW'({rec_req.word1, rec_req.word0}),
            answered: 1'b0,
            b_err: 1'b0
        };
        records[c].push_back(records_sent);
        record_writes[c].push_back(records_sent);
        record_open[c]++;
        rec_req_valid <= 1'b0;
        records_sent++;
        if (record_open[c] > record_peak) record_peak = record_open[c];
        if (record_open[c] > QrRecLimit) begin
          fail($sformatf("client %0d has %0d records open, more than %0d", c, record_open[c],
                         QrRecLimit));
        end
        if (hold_client >= 0 && c != hold_client && record_open[hold_client] == QrRecLimit) begin
          hold_others++;
          others_at_limit++;
        end
      end

      // A hold ends once the held client has sat at its limit for a while and the other clients'
      // records went on meanwhile. A hold that times out at the limit means they were blocked.
      if (hold_client < 0) begin
        if (records_sent >= hold_at && records_sent + 3 * QrRecLimit <= NumRecords) begin
          hold_client = $urandom_range(0, NumClients - 1);
          hold_cycles = 0;
          hold_limit_cycles = 0;
          hold_others = 0;
        end
      end else begin
        hold_cycles++;
        if (record_open[hold_client] == QrRecLimit) hold_limit_cycles++;
        if (hold_cycles == HoldTimeout && record_open[hold_client] == QrRecLimit) begin
          fail($sformatf("client %0d at its record limit, %0d records of other clients taken",
                         hold_client, hold_others));
        end
        if ((hold_limit_cycles >= HoldAtLimit && hold_others >= HoldOthers) ||
            hold_cycles == HoldTimeout) begin
          holds_full += hold_cycles != HoldTimeout;
          holds_timed_out += hold_cycles == HoldTimeout;
          hold_client = -1;
          hold_at = records_sent + $urandom_range(20, 80);
        end
      end

      // Records come in runs, so that they meet data writes and each other, and during a hold
      // most of them go to the held client. As the scheduler does, a record is offered only for a
      // client below its limit.
      if (record_run == 0 && $urandom_range(0, 40) == 0) record_run = $urandom_range(1, 8);
      if ((!rec_req_valid || rec_req_ready) && records_sent < NumRecords &&
          (record_run != 0 || hold_client >= 0)) begin
        automatic int c = $urandom_range(0, NumClients - 1);
        if (hold_client >= 0 && $urandom_range(0, 7) != 0) c = hold_client;
        for (int k = 0; k < NumClients && record_open[c] >= QrRecLimit; k++) begin
          c = (c + 1) % NumClients;
        end
        if (record_open[c] < QrRecLimit) begin
          if (record_run != 0) record_run--;
          rec_req_valid <= 1'b1;
          rec_req.client <= ClientW'(c);
          rec_req.ring_idx <= RingIdxW'($urandom);
          rec_req.word0 <= kc_qr_rec_word_t'($urandom);
          rec_req.word1 <= kc_qr_rec_word1_t'($urandom);
        end
      end
      if (rec_ack_valid) begin
        automatic int c = rec_ack.client;
        record_acks++;
        if (records[c].size() == 0) begin
          fail($sformatf("record answer for client %0d without a record", c));
        end else begin
          automatic record_t rec = record_info[records[c].pop_front()];
          if (!rec.answered) begin
            fail("record answered before its response");
          end else if (rec_ack.err !== rec.b_err) begin
            fail("record answer error");
          end
          record_open[c]--;
        end
      end
    end
  end

  // write subordinate, which takes AW and W in either order and pairs them in arrival order
  aw_t aws[$];
  w_t ws[$];
  b_t b_queue[NumClients+1][$];
  int aw_count = 0;
  int w_count = 0;
  int write_stall = 0;
  int response_stall = 0;
  logic aw_ready_q;
  logic aw_joined;
  logic w_waiting;
  int joined_writes = 0;
  int w_ahead = 0;
  int aw_ahead = 0;
  int write_wait = 0;
  bit write_stuck = 1'b0;

  // in a joined phase AWREADY waits for the write's data, which AXI allows and which hangs a
  // manager that holds W back until AWREADY
  assign awready = aw_ready_q && (!aw_joined || wvalid || w_waiting);

  task automatic check_write(input aw_t aw, input w_t w);
    if (aw.len != 0 || aw.size != AxiSize32 || aw.burst != AxiBurstIncr || !w.last) begin
      fail("write burst shape");
    end
    if ((w.data & ~strobe_mask(w.strb)) != '0) fail("write data outside the strobes");
    if (aw.id == DataWrId) begin
      if (data_writes.size() == 0) begin
        fail("data write without a beat");
      end else begin
        automatic data_write_t expected = data_writes.pop_front();
        data_writes_seen++;
        if (aw.addr != expected.addr || w.strb != expected.strb || w.data != expected.data) begin
          fail($sformatf(
               "job %0d data write at %h, expected %h", expected.job, aw.addr, expected.addr));
        end
        if (!inside_window(jobs[expected.job].client, aw.addr, BeatBytes)) begin
          fail("data write outside the window");
        end
        b_queue[0].push_back('{id: aw.id, job: expected.job, serial: -1});
      end
    end else begin
      automatic int c = int'(aw.id) - 1;
      if (c >= NumClients || record_writes[c].size() == 0) begin
        fail("record write without a request");
      end else begin
        automatic int serial = record_writes[c].pop_front();
        if (aw.addr != record_info[serial].addr || w.strb != '1 ||
            w.data != record_info[serial].data) begin
          fail($sformatf("record write of client %0d at %h", c, aw.addr));
        end
        if (!inside_window(c, aw.addr, BeatBytes)) fail("record write outside the window");
        b_queue[c+1].push_back('{id: aw.id, job: -1, serial: serial});
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      aw_joined <= 1'b0;
      w_waiting <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      write_wait = 0;
    end else begin
      // an entry offers its address and its data together, and never its data alone
      if (awvalid && !wvalid && aw_count == w_count) fail("write address offered without its data");
      if (wvalid && !awvalid && aw_count == w_count) fail("write data offered before its address");

      if (awvalid && awready) begin
        aws.push_back('{id: awid, addr: awaddr, len: awlen, size: awsize, burst: awburst});
        aw_count++;
        joined_writes += aw_joined;
        aw_ahead += !(wvalid && wready) && aw_count > w_count;
      end
      if (wvalid && wready) begin
        ws.push_back('{data: wdata, strb: wstrb, last: wlast});
        w_count++;
        w_ahead += !(awvalid && awready) && w_count > aw_count;
      end
      if (w_count > aw_count + 1 || aw_count > w_count + 1) fail("address and data apart by two");
      while (aws.size() != 0 && ws.size() != 0) check_write(aws.pop_front(), ws.pop_front());
      w_waiting <= ws.size() != 0;

      // a write channel that makes no progress for this long has hung
      if ((awvalid && !awready) || (wvalid && !wready)) begin
        write_wait++;
        if (write_wait == WriteWatchdog) begin
          errors++;
          $display("ERROR cycle %0d: write channel stuck for %0d cycles", cycle, WriteWatchdog);
          write_stuck = 1'b1;
        end
      end else begin
        write_wait = 0;
      end

      // long stalls fill the beat buffer and the response queue
      if (write_stall == 0 && $urandom_range(0, 400) == 0) write_stall = $urandom_range(20, 120);
      // a response stall lasts until the response queue has been full for a while, or times out
      if (response_stall == 0 && $urandom_range(0, 2000) == 0) response_stall = 1500;
      if (response_stall > 20 && !dut.u_wr.resp_room) response_stall = 20;
      if (write_stall != 0) write_stall--;
      if (response_stall != 0) response_stall--;
      if (cycle % JoinedPhase == 0) aw_joined <= 1'($urandom_range(0, 1));
      aw_ready_q <= write_stall == 0 && $urandom_range(0, 3) != 0;
      wready <= write_stall == 0 && $urandom_range(0, 3) != 0;

      if (bvalid && bready) begin
        automatic int q = int'(bid);
        automatic b_t b = b_queue[q].pop_front();
        automatic bit failed = bresp == AxiRespSlverr || bresp == AxiRespDecerr;
        bvalid <= 1'b0;
        if (q == 0) begin
          jobs[b.job].writes_open--;
          if (failed) jobs[b.job].write_err = 1'b1;
        end else begin
          record_info[b.serial].answered = 1'b1;
          record_info[b.serial].b_err = failed;
        end
      end
      if ((!bvalid || bready) && response_stall == 0 && $urandom_range(0, 2) != 0) begin
        automatic int ready_ids[$];
        int q;
        for (int k = 0; k <= NumClients; k++) begin
          if (b_queue[k].size() != 0 && !(hold_client >= 0 && k == hold_client + 1)) begin
            ready_ids.push_back(k);
          end
        end
        if (ready_ids.size() != 0) begin
          q = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          bvalid <= 1'b1;
          bid <= AxiIdW'(q);
          bresp <= ($urandom_range(0, 19) == 0) ? AxiRespSlverr : AxiRespOkay;
        end
      end
    end
  end

  // a window moves only while the unit holds nothing of its client, and it always keeps every job,
  // descriptor and record of the client inside
  int window_moves = 0;

  always @(posedge clk_i) begin
    if (rst_ni && $urandom_range(0, 7) == 0) begin
      automatic int c = $urandom_range(0, NumClients - 1);
      automatic bit wide = $urandom_range(0, 1);
      automatic bit idle = jobs_open[c] == 0 && record_open[c] == 0 &&
          !(desc_rd_req_valid && int'(desc_rd_req.client) == c) &&
          !(rec_req_valid && int'(rec_req.client) == c);
      foreach (desc_reqs[k]) if (desc_reqs[k].client == c) idle = 1'b0;
      if (idle && (cfg[c].win_base == window_base(c)) == wide) begin
        cfg[c].win_base <= window_base(c) - (wide ? AddrW'(WindowMargin) : '0);
        cfg[c].win_limit <= window_limit(c) + (wide ? AddrW'(WindowMargin) : '0);
        window_moves++;
      end
    end
  end

  // corner cases reached, read through the hierarchy
  int skid_loads = 0;
  int beat_moves_run = 0;
  int skid_four_moves = 0;
  int bursts_dropped = 0;
  int contexts_full = 0;
  int buffer_full = 0;
  int queue_full = 0;
  int smallest_shifts = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      skid_loads += dut.u_land.skid_load;
      beat_moves_run = dut.u_land.move_meets_beat ? beat_moves_run + 1 : 0;
      skid_four_moves += beat_moves_run >= 4;
      bursts_dropped += dut.u_rd.burst_drop;
      contexts_full += &dut.u_rd.ctx_busy_q[NumRdCtx-2:0];
      buffer_full += dut.u_wr.buf_count == QrWbCredits;
      queue_full += !dut.u_wr.resp_room;
      smallest_shifts += scan_valid && scan.shift == 7;
    end
  end

  // every model starts again from nothing, also after a reset in mid-traffic
  task automatic start_over();
    for (int j = 0; j < NumJobs; j++) make_job(j);
    foreach (jobs_open[c]) jobs_open[c] = 0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_state[s] = SlotFree;
      slot_job[s] = 0;
      slot_free_at[s] = 0;
    end
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    foreach (id_open[i]) id_open[i] = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      records[c].delete();
      record_writes[c].delete();
      record_open[c] = 0;
    end
    for (int k = 0; k <= NumClients; k++) b_queue[k].delete();
    record_info.delete();
    moves.delete();
    wr_done_order.delete();
    data_writes.delete();
    bursts.delete();
    desc_reqs.delete();
    aws.delete();
    ws.delete();
    poison_pass.delete();
    line_reads.delete();
    next_job = 0;
    jobs_ended = 0;
    credits = QrWbCredits;
    desc_beat_count = 0;
    desc_sent = 0;
    desc_done = 0;
    records_sent = 0;
    record_acks = 0;
    record_run = 0;
    hold_client = -1;
    hold_at = $urandom_range(10, 60);
    others_at_limit = 0;
    aw_count = 0;
    w_count = 0;
    last_rlast = 1'b1;
  endtask

  // run
  initial begin
    int reset_at;
    start_over();
    #1 rst_ni = 1'b0;
    bind_valid = 1'b0;
    issue_valid = 1'b0;
    beat_valid = 1'b0;
    bind_data = '0;
    issue = '0;
    beat = '0;
    desc_rd_req = '0;
    rec_req = '0;
    bid = '0;
    bresp = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    // reset under full traffic, then run the whole test
    reset_at = $urandom_range(2000, 8000);
    while (cycle < reset_at) @(posedge clk_i);
    rst_ni <= 1'b0;
    @(posedge clk_i);
    start_over();
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    $display("reset at cycle %0d", reset_at);

    while (cycle < Timeout && !(jobs_ended == NumJobs && wr_done_order.size() == 0 &&
                                 records_sent == NumRecords && record_acks == NumRecords &&
                                 desc_sent == NumDescReads && desc_reqs.size() == 0) &&
           !write_stuck) begin
      @(posedge clk_i);
    end
    repeat (50) @(posedge clk_i);
    if (cycle >= Timeout) fail("time-out");
    if (credits != QrWbCredits) fail($sformatf("%0d write credits at the end", credits));
    if (data_writes.size() != 0) fail("data writes missing");
    for (int c = 0; c < NumClients; c++) begin
      if (record_writes[c].size() != 0) fail($sformatf("records of client %0d not written", c));
      if (records[c].size() != 0) fail($sformatf("records of client %0d not answered", c));
    end
    $display("jobs %0d, rows landed %0d, landing reads %0d, scans %0d, write ends %0d", jobs_ended,
             landed_seen, land_checks, scans_checked, wr_done_seen);
    $display("data writes %0d, records %0d, descriptor reads %0d, read bursts %0d, beats %0d",
             data_writes_seen, record_acks, desc_done, reads_seen, read_beats);
    $display("interleaved beats %0d, cycles %0d", interleaved, cycle);
    $display("skid loads %0d, bursts dropped %0d, window moves %0d", skid_loads, bursts_dropped,
             window_moves);
    $display("move reads met by beats four cycles in a row %0d", skid_four_moves);
    $display("cycles with every data context busy %0d", contexts_full);
    $display("cycles with the beat buffer full %0d, with the response queue full %0d", buffer_full,
             queue_full);
    $display("scans with the smallest shift %0d", smallest_shifts);
    $display("writes in joined phases %0d, data taken ahead %0d, address taken ahead %0d",
             joined_writes, w_ahead, aw_ahead);
    $display("record holds at the limit %0d, timed out %0d, most records open for one client %0d",
             holds_full, holds_timed_out, record_peak);
    $display("records of other clients taken while one client was at its limit %0d",
             others_at_limit);
    if (skid_loads == 0 || contexts_full == 0 || interleaved == 0 || buffer_full == 0 ||
        queue_full == 0 || smallest_shifts == 0 || joined_writes == 0 || w_ahead == 0 ||
        aw_ahead == 0 || holds_full == 0) begin
      fail("a corner case was not reached");
    end
    if (skid_four_moves == 0) fail("no four move reads in a row met read beats");
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

endmodule

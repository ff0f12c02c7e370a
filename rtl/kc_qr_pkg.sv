package kc_qr_pkg;

  import kc_pkg::*;

  // block configuration
  localparam int unsigned QrMaxRows = 64;
  localparam int unsigned QrMaxCols = 8;
  localparam int unsigned QrElems = QrMaxCols + 1;
  localparam int unsigned QrBElem = QrMaxCols;
  localparam int unsigned QrNumContexts = 4;
  localparam int unsigned QrLandEntries = 16;
  localparam int unsigned QrLandDepth = NumSlots * QrLandEntries;
  localparam int unsigned QrNumTags = 64;
  localparam int unsigned QrMaxTagsPerClient = 48;
  localparam int unsigned QrKeptSlots = 2;
  localparam int unsigned QrWbCredits = 8;
  // open records of one client, each waiting for its write response
  localparam int unsigned QrRecLimit = 32;
  localparam int unsigned QrNumLanes = QrElems;

  localparam int unsigned QrRowsW = $clog2(QrMaxRows + 1);
  localparam int unsigned QrRowIdxW = $clog2(QrMaxRows);
  localparam int unsigned QrColsW = $clog2(QrMaxCols + 1);
  localparam int unsigned QrColW = $clog2(QrMaxCols);
  localparam int unsigned QrCtxW = $clog2(QrNumContexts);
  localparam int unsigned QrEntryW = $clog2(QrLandEntries);
  localparam int unsigned QrLandAddrW = $clog2(QrLandDepth);
  localparam int unsigned QrTagW = $clog2(QrNumTags);
  localparam int unsigned QrCostW = QrRowsW + QrColsW;

  // issues of an m x n job at most: a move and n steps per row, then root, exponents,
  // n reciprocals, n back steps, n row beats and the x beat
  localparam int unsigned QrMaxJobIssues = (QrMaxRows + 3) * (QrMaxCols + 1);

  // issue wait before an aged grant
  localparam int unsigned QrIssueAgeLimit = 64;

  // deficit round robin quantum, in issues per unit of weight
  localparam int unsigned QrQuantumShift = 7;

  // Issue cycles of one client between two job ends. No job ends in between, so every slot
  // takes at most one job's issues.
  localparam int unsigned QrIssuedW = $clog2(NumSlots * QrMaxJobIssues + 1);

  // number formats
  localparam int unsigned QrElemW = 28;
  localparam int unsigned QrCsW = 24;
  localparam int unsigned QrCsFrac = 22;
  localparam int unsigned QrYW = 24;
  localparam int unsigned QrShiftW = 5;
  localparam int unsigned QrMaxShift = 25;
  localparam int unsigned QrNormLimitW = 52;
  localparam int unsigned QrSumW = 37;
  localparam int unsigned QrResW = 56;
  localparam int unsigned QrXW = 48;
  localparam int unsigned QrBackW = 76;
  localparam int unsigned QrFxW = 6;
  localparam int unsigned QrFxBase = 35;
  localparam int unsigned QrOutExpW = 5;
  localparam int unsigned QrXExpW = 6;
  localparam int unsigned QrRecExpW = 8;
  localparam int unsigned QrBElemOut = 15;

  // returned elements
  localparam int unsigned QrOutW = 16;
  localparam int unsigned QrOutMagW = QrOutW - 1;
  localparam logic [QrOutW-1:0] QrOutMax = QrOutW'((1 << QrOutMagW) - 1);

  // fixed offsets from the issue cycle I of an operation
  localparam int unsigned QrOperandAt = 1;
  localparam int unsigned QrRowReadAt = 18;
  localparam int unsigned QrGenOutAt = 19;
  localparam int unsigned QrLandReadAt = 20;
  localparam int unsigned QrBeatAt = 21;
  localparam int unsigned QrWriteAt = 22;
  localparam int unsigned QrResAddAt = 23;
  localparam int unsigned QrDoneAt = 24;
  localparam int unsigned QrBackWriteAt = 30;
  // stages of the shared issue pipe, stage k holding the operation issued k cycles ago
  localparam int unsigned QrPipeDepth = QrBackWriteAt;

  // register values
  localparam logic [31:0] QrBlockIdValue = 32'h4b51_0100;
  localparam logic [31:0] QrConfigValue = {
    8'(NumClients), 8'(QrNumTags), 8'(QrNumLanes), 8'(NumSlots)
  };

  typedef enum logic [3:0] {
    QrOpFactor = 4'd0,
    QrOpSolve  = 4'd1
  } kc_qr_opcode_e;

  // issued operations
  typedef enum logic [3:0] {
    QrMove    = 4'd0,
    QrZeroRow = 4'd1,
    QrLoad    = 4'd2,
    QrRotate  = 4'd3,
    QrRecip   = 4'd4,
    QrRoot    = 4'd5,
    QrExp     = 4'd6,
    QrBack    = 4'd7,
    QrWbRow   = 4'd8,
    QrWbX     = 4'd9
  } kc_qr_op_e;

  // descriptor control word, bits 31:0 of the ring entry
  typedef struct packed {
    logic [11:0] reserved2;
    logic [3:0] cols;
    logic reserved1;
    logic [6:0] rows;
    logic [3:0] reserved0;
    logic [3:0] opcode;
  } kc_qr_desc_ctrl_t;

  // parsed descriptor from a client queue, head fields as kc_job_desc_t
  typedef struct packed {
    kc_status_e pre_status;
    logic [RingIdxW-1:0] ring_idx;
    logic phase;
    kc_qr_opcode_e opcode;
    logic [QrRowsW-1:0] rows;
    logic [QrColsW-1:0] cols;
    logic [UserTagW-1:0] user_tag;
    logic [AddrW-1:0] a_addr;
    logic [AddrW-1:0] r_addr;
    logic [AddrW-1:0] x_addr;
  } kc_qr_job_desc_t;

  localparam int unsigned QrPayloadW = $bits(kc_qr_job_desc_t) - DescHeadW;

  // record word 0, bits 31:0 of the ring entry
  typedef struct packed {
    logic signed [QrRecExpW-1:0] x_exp;
    logic signed [QrRecExpW-1:0] r_exp;
    logic [3:0] reserved1;
    logic [3:0] fail_col;
    logic sat;
    kc_status_e status;
    logic [2:0] reserved0;
    logic phase;
  } kc_qr_rec_word_t;

  // record word 1
  typedef struct packed {
    logic [QrOutW-1:0]   residual;
    logic [UserTagW-1:0] user_tag;
  } kc_qr_rec_word1_t;

  // job bound to a slot, scheduler to dma and sequencer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrTagW-1:0] tag;
    logic [ClientW-1:0] client;
    kc_qr_opcode_e opcode;
    logic [QrRowsW-1:0] rows;
    logic [QrColsW-1:0] cols;
    logic [EpsW-1:0] epsilon;
    logic [AddrW-1:0] a_addr;
    logic [AddrW-1:0] r_addr;
    logic [AddrW-1:0] x_addr;
  } kc_qr_bind_t;

  // scan finished, dma to sequencer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrShiftW-1:0] shift;
  } kc_qr_scan_t;

  // row written into the landing buffer, dma to sequencer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrEntryW-1:0] entry;
    // element k of a_0 to a_7 is not zero
    logic [QrMaxCols-1:0] nonzero;
  } kc_qr_landed_t;

  // reads of a slot's job ended, dma to sequencer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic err;
  } kc_qr_rd_done_t;

  // issued operation, sequencer to every datapath unit, in cycle I
  typedef struct packed {
    kc_qr_op_e op;
    logic [SlotW-1:0] slot;
    logic [QrCtxW-1:0] ctx;
    logic [QrColW-1:0] col;
    logic [QrEntryW-1:0] entry;
    logic [QrShiftW-1:0] shift;
    logic [QrColsW-1:0] cols;
    // r row still empty, for a writeback read
    logic empty;
    // last data beat of the job
    logic last;
  } kc_qr_issue_t;

  // generator result, in cycle I + QrGenOutAt
  typedef struct packed {
    logic signed [QrCsW-1:0] c;
    logic signed [QrCsW-1:0] s;
    logic [QrYW-1:0] y;
    logic signed [HalfExpW-1:0] half_exp;
    logic [QrElemW-1:0] root;
    logic sat;
  } kc_qr_gen_t;

  // c and s again, one copy for each rotation lane, in cycle I + QrGenOutAt
  typedef struct packed {
    logic signed [QrCsW-1:0] c;
    logic signed [QrCsW-1:0] s;
  } kc_qr_cs_t;

  typedef logic signed [QrElems-1:0][QrElemW-1:0] kc_qr_row_t;

  // r row write, rotation array to r store, in cycle I + QrWriteAt
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrColW-1:0] row;
    kc_qr_row_t data;
  } kc_qr_rrow_wr_t;

  // residual sum addition, rotation array to r store, in cycle I + QrResAddAt
  typedef struct packed {
    logic [SlotW-1:0]  slot;
    logic [QrResW-1:0] value;
  } kc_qr_res_add_t;

  // context written, rotation array to sequencer, in cycle I + QrWriteAt
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrCtxW-1:0] ctx;
    logic [QrMaxCols-1:0] nonzero;
    logic sat;
  } kc_qr_ctx_wb_t;

  // per-slot output formats, r store to rotation array and back substitution
  typedef struct packed {
    logic [QrOutExpW-1:0] r_shift;
    logic [QrFxW-1:0] fx;
  } kc_qr_fmt_t;

  // exponent choice, r store to sequencer, in cycle I + QrWriteAt of a QrExp
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrOutExpW-1:0] r_shift;
    logic [QrFxW-1:0] fx;
    logic [QrOutW-1:0] residual;
    logic sat;
  } kc_qr_exp_t;

  // reciprocal of a diagonal element, 1/R_jj = y * 2^(-30 - half_exp)
  typedef struct packed {
    logic [QrYW-1:0] y;
    logic signed [HalfExpW-1:0] half_exp;
  } kc_qr_recip_t;

  // back substitution step written, in cycle I + QrBackWriteAt
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrColW-1:0] col;
    logic sat;
  } kc_qr_back_done_t;

  // formatted data beat, rotation array or back substitution to dma, in cycle I + QrBeatAt
  typedef struct packed {
    logic [SlotW-1:0] slot;
    // r row index, or QrMaxCols for the x beat
    logic [QrColsW-1:0] index;
    logic last;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
    // exponent of x, valid on the x beat
    logic [QrXExpW-1:0] x_shift;
    logic sat;
  } kc_qr_beat_t;

  // slot finished, sequencer to scheduler
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic rd_err;
    logic rank_def;
    logic [QrColW-1:0] fail_col;
    logic sat;
    logic signed [QrRecExpW-1:0] r_exp;
    logic signed [QrRecExpW-1:0] x_exp;
    logic [QrOutW-1:0] residual;
    // issue cycles each client received after the previous job end, up to this one
    logic [NumClients-1:0][QrIssuedW-1:0] issued;
  } kc_qr_job_end_t;

  // rank check, sequencer to r store, answered in the next cycle
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [EpsW-1:0] epsilon;
    logic [QrShiftW-1:0] shift;
  } kc_qr_rank_req_t;

  // data writes of a job finished, dma to scheduler
  typedef struct packed {
    logic [QrTagW-1:0] tag;
    logic wr_err;
  } kc_qr_wr_done_t;

  // completion record, scheduler to dma
  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [RingIdxW-1:0] ring_idx;
    kc_qr_rec_word_t word0;
    kc_qr_rec_word1_t word1;
  } kc_qr_rec_req_t;

  // widest value whose bit length is taken
  localparam int unsigned QrLengthInW = 64;
  localparam int unsigned QrLengthW = $clog2(QrLengthInW + 1);

  function automatic logic [QrLengthW-1:0] bit_length(input logic [QrLengthInW-1:0] value);
    logic [QrLengthW-1:0] length;
    length = '0;
    for (int b = 0; b < QrLengthInW; b++) begin
      if (value[b]) length = QrLengthW'(b + 1);
    end
    return length;
  endfunction

  function automatic logic [QrColW-1:0] lowest_col(input logic [QrMaxCols-1:0] mask);
    logic [QrColW-1:0] col;
    col = '0;
    for (int k = QrMaxCols - 1; k >= 0; k--) begin
      if (mask[k]) col = QrColW'(k);
    end
    return col;
  endfunction

  // output shift of a magnitude, before the round-up
  function automatic logic [QrLengthW-1:0] out_shift_base(input logic [QrLengthInW-1:0] value);
    logic [QrLengthW-1:0] length;
    length = bit_length(value);
    return (length > QrLengthW'(QrOutMagW)) ? length - QrLengthW'(QrOutMagW) : '0;
  endfunction

  // one more when the magnitude rounds up to 2^15 at that shift
  function automatic logic out_shift_carry(input logic [QrLengthInW-1:0] value,
                                           input logic [QrLengthW-1:0] base);
    logic [QrLengthInW:0] rounded;
    rounded = {1'b0, value} + ((base == '0) ? '0 : (QrLengthInW + 1)'(1) << (base - 1'b1));
    return (base != '0) && ((rounded >> (base + QrLengthW'(QrOutMagW))) != '0);
  endfunction

endpackage

package kc_pkg;

  // block configuration
  localparam int unsigned NumClients = 4;
  localparam int unsigned NumSlots = 16;
  localparam int unsigned NumDot = 8;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned MaxOrder = 16;
  localparam int unsigned NumTags = 48;
  localparam int unsigned MaxTagsPerClient = 40;
  localparam int unsigned ReservedTags = 2;
  localparam int unsigned GuaranteedSlots = 2;
  localparam int unsigned NumFrames = 8;
  localparam int unsigned FrameBeats = 16;
  localparam int unsigned NumRdCtx = 16;
  localparam int unsigned DescQueueDepth = 16;
  localparam int unsigned DescRefillFree = 8;
  localparam int unsigned WrOutstanding = 128;
  localparam int unsigned IssueAgeLimit = 16;
  localparam int unsigned MaxRhs = 4;
  localparam int unsigned RhsFrameBeat = 9;

  localparam int unsigned ClientW = $clog2(NumClients);
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned TagW = $clog2(NumTags);
  localparam int unsigned FrameW = $clog2(NumFrames);
  localparam int unsigned FrameBeatW = $clog2(FrameBeats);
  localparam int unsigned RdCtxW = $clog2(NumRdCtx);
  localparam int unsigned IdxW = $clog2(MaxOrder);
  localparam int unsigned OrderW = IdxW + 1;
  localparam int unsigned DotW = $clog2(NumDot);
  localparam int unsigned MaxPasses = NumBanks;
  localparam int unsigned PassW = $clog2(MaxPasses);

  // number formats
  localparam int unsigned AW = 16;
  localparam int unsigned ElemW = 20;
  localparam int unsigned GuardW = ElemW - AW;
  localparam int unsigned AccW = 48;
  localparam int unsigned WinW = 24;
  localparam int unsigned RecipW = 18;
  localparam int unsigned SqrtW = 18;
  localparam int unsigned MantW = 16;
  localparam int unsigned HalfExpW = 6;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned FracW = 4;
  localparam int unsigned LfracW = 5;
  localparam int unsigned EpsW = 16;
  localparam int unsigned WeightW = 4;
  localparam int unsigned NrhsW = 3;
  localparam int unsigned RhsAlign = 15;
  localparam int unsigned XfracW = 8;
  localparam int unsigned XfracBias = 12;
  localparam int unsigned RowBits = MaxOrder * ElemW;
  localparam int unsigned SlotBits = MaxOrder * RowBits;

  // bus widths
  localparam int unsigned AddrW = 32;
  localparam int unsigned DataW = 256;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned RingIdxW = 12;
  localparam int unsigned RingSizeW = RingIdxW + 1;
  localparam int unsigned UserTagW = 16;
  localparam int unsigned MaxBurst = 8;
  localparam int unsigned BurstBoundary = 256;
  localparam int unsigned DescBytes = 32;

  // write IDs: data on 0, records on 1 + client
  localparam logic [AxiIdW-1:0] DataWrId = '0;
  localparam logic [AxiIdW-1:0] RecWrIdBase = AxiIdW'(1);

  // axi constants
  localparam logic [2:0] AxiSize32 = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  // register map
  localparam logic [31:0] BlockIdValue = 32'h4b43_0100;
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegInstance = 12'h004;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqSummary = 12'h00c;
  localparam logic [ApbAddrW-1:0] RegClientBase = 12'h100;
  localparam int unsigned ClientStride = 'h40;
  localparam logic [5:0] RegCtrl = 6'h00;
  localparam logic [5:0] RegStatus = 6'h04;
  localparam logic [5:0] RegRingBase = 6'h08;
  localparam logic [5:0] RegRingSize = 6'h0c;
  localparam logic [5:0] RegHead = 6'h10;
  localparam logic [5:0] RegTail = 6'h14;
  localparam logic [5:0] RegWinBase = 6'h18;
  localparam logic [5:0] RegWinLimit = 6'h1c;
  localparam logic [5:0] RegWeight = 6'h20;
  localparam logic [5:0] RegEpsilon = 6'h24;
  localparam logic [5:0] RegIrqStatus = 6'h28;
  localparam logic [5:0] RegIrqEnable = 6'h2c;
  localparam logic [5:0] RegFailIndex = 6'h30;

  localparam int unsigned IrqDoneBit = 0;
  localparam int unsigned IrqErrorBit = 1;
  localparam int unsigned IrqDrainedBit = 2;
  localparam int unsigned IrqW = 3;

  typedef enum logic [3:0] {
    OpFactor = 4'd0,
    OpSolve  = 4'd1
  } kc_opcode_e;

  typedef enum logic [2:0] {
    StDone    = 3'd0,
    StNotPd   = 3'd1,
    StReadErr = 3'd2,
    StWriteErr = 3'd3,
    StWindowErr = 3'd4,
    StBadDesc = 3'd5
  } kc_status_e;

  typedef enum logic [1:0] {
    HaltNone       = 2'd0,
    HaltFetchErr   = 2'd1,
    HaltRecordErr  = 2'd2,
    HaltRingWindow = 2'd3
  } kc_halt_e;

  // descriptor control word, bits 31:0 of the ring entry
  typedef struct packed {
    logic [3:0] reserved3;
    logic [3:0] bfrac;
    logic       reserved2;
    logic [2:0] nrhs;
    logic [3:0] afrac;
    logic [2:0] reserved1;
    logic [4:0] order;
    logic [3:0] reserved0;
    logic [3:0] opcode;
  } kc_desc_ctrl_t;

  // record word 0, bits 31:0 of the ring entry
  typedef struct packed {
    logic [10:0]       reserved2;
    logic [LfracW-1:0] lfrac;
    logic [3:0]        reserved1;
    logic [IdxW-1:0]   fail_col;
    logic              sat;
    kc_status_e        status;
    logic [2:0]        reserved0;
    logic              phase;
  } kc_rec_word_t;

  typedef struct packed {
    logic [UserTagW-XfracW-1:0] reserved;
    logic [XfracW-1:0] xfrac;
    logic [UserTagW-1:0] user_tag;
  } kc_rec_word1_t;

  // parsed descriptor from a client queue
  typedef struct packed {
    kc_status_e pre_status;
    logic [RingIdxW-1:0] ring_idx;
    logic phase;
    kc_opcode_e opcode;
    logic [OrderW-1:0] order;
    logic [FracW-1:0] afrac;
    logic [2:0] nrhs;
    logic [FracW-1:0] bfrac;
    logic [UserTagW-1:0] user_tag;
    logic [AddrW-1:0] a_addr;
    logic [AddrW-1:0] l_addr;
    logic [AddrW-1:0] b_addr;
  } kc_job_desc_t;

  // descriptor check, block decoder to the rings
  localparam int unsigned DescWords = 5;
  localparam int unsigned DescBeatW = DescWords * 32;
  // up to 64 rows of 32 bytes
  localparam int unsigned RangeBytesW = 12;
  localparam int unsigned NumRanges = 3;

  typedef struct packed {
    // a range left clear is not checked
    logic check;
    logic [AddrW-1:0] addr;
    logic [RangeBytesW-1:0] bytes;
  } kc_range_t;

  typedef struct packed {
    logic bad;
    kc_range_t [NumRanges-1:0] range;
  } kc_desc_check_t;

  // pre_status, ring_idx and phase lead every queued descriptor
  localparam int unsigned DescHeadW = $bits(kc_status_e) + RingIdxW + 1;
  localparam int unsigned CholPayloadW = $bits(kc_job_desc_t) - DescHeadW;

  // descriptor fetch, registers to dma
  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [AddrW-1:0] addr;
    logic [2:0] len;
  } kc_desc_rd_req_t;

  // descriptor beat, dma to registers
  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [DataW-1:0] data;
    logic err;
    logic last;
  } kc_desc_rd_beat_t;

  // matrix load, scheduler to dma
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FrameW-1:0] frame;
    logic [ClientW-1:0] client;
    kc_opcode_e opcode;
    logic [OrderW-1:0] order;
    logic [2:0] nrhs;
    logic [AddrW-1:0] a_addr;
    logic [AddrW-1:0] l_addr;
    logic [AddrW-1:0] b_addr;
  } kc_load_req_t;

  // frame filled, dma to scheduler
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FrameW-1:0] frame;
    logic rd_err;
  } kc_load_done_t;

  // frame to slot transfer, scheduler to dma
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FrameW-1:0] frame;
    logic [SlotW-1:0] slot;
    logic [ClientW-1:0] client;
    kc_opcode_e opcode;
    logic [OrderW-1:0] order;
    logic [FracW-1:0] afrac;
    logic [2:0] nrhs;
    logic [FracW-1:0] bfrac;
  } kc_xfer_req_t;

  // slot loaded, dma to sequencer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    logic [ClientW-1:0] client;
    kc_opcode_e opcode;
    logic [OrderW-1:0] order;
    logic [FracW-1:0] afrac;
    logic [2:0] nrhs;
    logic [FracW-1:0] bfrac;
    logic [ShiftW-1:0] shift;
    logic signed [AW-1:0] a00;
  } kc_slot_start_t;

  // slot released, sequencer to scheduler
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
    logic not_pd;
    logic [IdxW-1:0] fail_col;
    logic sat;
    logic [ShiftW-1:0] shift;
  } kc_slot_done_t;

  // slot store row write, every row of one slot with element masks
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [MaxOrder-1:0][MaxOrder-1:0] mask;
    logic [MaxOrder-1:0][MaxOrder-1:0][ElemW-1:0] data;
  } kc_slot_wr_t;

  // slot store read data, every row of one slot
  typedef logic [MaxOrder-1:0][MaxOrder-1:0][ElemW-1:0] kc_slot_rows_t;

  // reciprocal store entry
  typedef struct packed {
    logic signed [HalfExpW-1:0] half_exp;
    logic [RecipW-1:0] recip;
  } kc_recip_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] idx;
    kc_recip_t value;
  } kc_recip_wr_t;

  // issue and scale kinds
  typedef enum logic [1:0] {
    StepFactor  = 2'd0,
    StepForward = 2'd1,
    StepBack    = 2'd2
  } kc_step_e;

  // column issue, sequencer to dot array, aligned with the read data
  // pass is the bank group that the units serve, last marks the final pass of the column or step
  typedef struct packed {
    logic [PassW-1:0] pass;
    logic last;
    kc_step_e step;
    logic [NrhsW-1:0] nrhs;
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] col;
    logic [OrderW-1:0] order;
    logic [ShiftW-1:0] shift;
  } kc_issue_t;

  // residuals of one column written to the residual buffer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0]  col;
  } kc_res_ready_t;

  // pivot to the square-root unit
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0]  col;
    logic [AccW-1:0]  value;
  } kc_pivot_t;

  // square-root unit result
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] col;
    logic [RecipW-1:0] recip;
    logic [SqrtW-1:0] root;
    logic signed [HalfExpW-1:0] half_exp;
  } kc_root_t;

  // scale command, sequencer to dot array
  typedef struct packed {
    kc_step_e step;
    logic [NrhsW-1:0] nrhs;
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] col;
    logic [OrderW-1:0] order;
    logic [RecipW-1:0] recip;
    logic [SqrtW-1:0] root;
    logic signed [HalfExpW-1:0] half_exp;
  } kc_scale_cmd_t;

  // column written, dot array to sequencer
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] col;
    logic sat;
  } kc_col_done_t;

  typedef enum logic [2:0] {
    WbLine = 3'd0,
    WbRecipLo = 3'd1,
    WbRecipHi = 3'd2,
    WbEnd = 3'd3,
    WbSolution = 3'd4
  } kc_wb_kind_e;

  // writeback beat, sequencer to dma
  typedef struct packed {
    logic [TagW-1:0] tag;
    kc_wb_kind_e kind;
    // line of packed L, or right-hand side of a solution
    logic [IdxW-1:0] index;
    // strobes cover bytes 0 to bytes-1
    logic [$clog2(BeatBytes):0] bytes;
    logic [OrderW-1:0] order;
    logic [DataW-1:0] data;
  } kc_wb_t;

  // data writes of a job finished, dma to scheduler
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic wr_err;
  } kc_wr_done_t;

  // completion record, scheduler to dma
  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [RingIdxW-1:0] ring_idx;
    kc_rec_word_t word0;
    kc_rec_word1_t word1;
  } kc_rec_req_t;

  // record write response, dma to registers
  typedef struct packed {
    logic [ClientW-1:0] client;
    logic err;
  } kc_rec_ack_t;

  // per-client settings, registers to the other units
  typedef struct packed {
    logic enable;
    logic halted;
    logic [AddrW-1:0] ring_base;
    logic [AddrW-1:0] win_base;
    logic [AddrW-1:0] win_limit;
    logic [WeightW-1:0] weight;
    logic [EpsW-1:0] epsilon;
  } kc_client_cfg_t;

  // helpers shared by the units and their assertions
  function automatic logic [AxiLenW-1:0] beats_of_order(input logic [OrderW-1:0] order);
    logic [9:0] bytes;
    bytes = 10'(order) * (10'(order) + 10'd1);
    return AxiLenW'((bytes + 10'd31) >> 5);
  endfunction

  function automatic logic [9:0] recip_offset(input logic [OrderW-1:0] order);
    logic [9:0] bytes;
    bytes = 10'(order) * (10'(order) + 10'd1);
    return (bytes + 10'd31) & ~10'd31;
  endfunction

  function automatic logic in_window(input logic [AddrW-1:0] addr,
                                     input logic [RangeBytesW-1:0] bytes,
                                     input logic [AddrW-1:0] base, input logic [AddrW-1:0] limit);
    logic [AddrW:0] last;
    last = {1'b0, addr} + (AddrW + 1)'(bytes);
    return (addr >= base) && (last <= {1'b0, limit});
  endfunction

endpackage

// Shared constants, formats and codes of the block
package wk_pkg;

  // Build limits
  localparam int KMax = 8192;
  localparam int KMin = 256;
  localparam int KStep = 64;
  localparam int KWidth = 14;
  localparam int NcbMax = 3 * KMax + 12;
  localparam int EWidth = 15;
  localparam int NumTail = 12;
  localparam int MaxIterations = 16;
  localparam int HalfIterWidth = 6;

  // Fixed point
  localparam int LlrWidth = 6;
  localparam int LlrMax = 31;
  localparam int ExtWidth = 8;
  localparam int ExtMax = 127;
  localparam int AprWidth = 8;
  localparam int MetricWidth = 10;
  localparam int StartPenalty = 128;
  localparam int SubWindowSteps = 32;
  localparam int SubWindowPairs = SubWindowSteps / 2;

  // Double-binary code: a-priori clip of the symbol values, and the K period without a
  // circulation state
  localparam int DbAprClip = 58;
  localparam int DbSubWindowSteps = 32;
  localparam int DbNoCirculationK = 448;

  // Log-MAP mode: clip of the double-binary symbol a-priori values, from the span proof of
  // the code definition (Log-MAP mode). The correction table assumes 4 LLR units per nat.
  localparam int DbAprClipLogMap = 55;

  // Fault handling limits
  localparam int FaultBoundCycles = 4000;
  localparam int ConflictBudget = 64000;
  localparam int WdogWidth = 16;
  localparam int WdogLimitReset = 2000;

  // Bus widths
  localparam int AddrWidth = 48;
  localparam int AxiDataWidth = 256;
  localparam int AxiStrbWidth = AxiDataWidth / 8;
  localparam int AxiIdWidth = 4;
  localparam int AxiLiteAddrWidth = 16;
  localparam int AxiLiteDataWidth = 32;
  localparam int BeatBytes = AxiDataWidth / 8;
  localparam int BeatCountWidth = 6;
  localparam int XferLenWidth = 24;
  localparam int MaxBurstBeats = 4;
  localparam int BurstBytes = MaxBurstBeats * BeatBytes;
  localparam int MaxReadsOutstanding = 16;
  localparam int MaxWritesOutstanding = 8;
  localparam int AbandonWidth = 4;

  // AXI response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // Queues and rings
  localparam int NumQueues = 4;
  localparam int QueueWidth = 2;
  localparam int RingIndexWidth = 12;
  localparam int RingSizeMax = 4096;
  localparam int DescBytes = 64;
  localparam int CplBytes = 32;
  localparam int DescWidth = DescBytes * 8;
  localparam int CplWidth = CplBytes * 8;

  // HARQ
  localparam int NumProcesses = 256;
  localparam int PidWidth = 8;
  localparam int SeqWidth = 16;
  localparam int SbHeaderBytes = 32;
  localparam int SbStrideMin = 32768;
  localparam logic [31:0] SbMagic = 32'h3142_5357;

  // Interleaver table
  localparam int TableEntries = 128;
  localparam int TableIndexWidth = 7;
  localparam int IlWidth = 13;

  // Decoder array
  localparam int SegPairWidth = 9;
  localparam int SegLenWidth = 13;
  localparam int SisoRdLatency = 4;
  localparam int SisoWrLatency = 4;

  // Job contexts held by the scheduler
  localparam int NumCtx = 8;
  localparam int CtxWidth = 3;

  typedef enum logic [3:0] {
    CtxFree,
    CtxFetch,
    CtxStaged,
    CtxLoad,
    CtxReady,
    CtxDecode,
    CtxOutput,
    CtxWriteback,
    CtxEncode,
    CtxRecord
  } ctx_state_e;

  // DMA clients
  localparam int NumRdClients = 4;
  localparam int NumWrClients = 5;
  localparam int RdDesc = 0;
  localparam int RdRecord = 1;
  localparam int RdLlr = 2;
  localparam int RdPayload = 3;
  localparam int WrCpl = 0;
  localparam int WrOutput = 1;
  localparam int WrRecord = 2;
  localparam int WrEncoded = 3;
  localparam int WrSoft = 4;

  typedef enum logic [7:0] {
    OpDecode = 8'h01,
    OpEncode = 8'h02
  } opcode_e;

  typedef enum logic [7:0] {
    StatusOk = 8'h00,
    StatusCrcFail = 8'h01,
    StatusDescInvalid = 8'h02,
    StatusTableInvalid = 8'h03,
    StatusDmaReadError = 8'h04,
    StatusDmaWriteError = 8'h05,
    StatusTimeout = 8'h06
  } status_e;

  // Completion flag bits
  localparam int FlagSbDiscarded = 0;
  localparam int FlagIlConflict = 1;
  localparam int FlagCrcPass = 2;
  localparam int FlagWritesPending = 3;

  // Detail codes of DESC_INVALID
  typedef enum logic [7:0] {
    FieldNone = 8'h00,
    FieldOpcode = 8'h01,
    FieldK = 8'h02,
    FieldE = 8'h03,
    FieldRv = 8'h04,
    FieldIterations = 8'h05,
    FieldHarq = 8'h06,
    FieldReserved = 8'h07,
    FieldAddress = 8'h08,
    FieldCirculation = 8'h09,
    FieldLogMap = 8'h0A,
    FieldExport = 8'h0B
  } field_e;

  // Code of a job, from the descriptor's CODE bit
  typedef enum logic {
    CodeBinary = 1'b0,
    CodeDoubleBinary = 1'b1
  } code_e;

  // Circulation state of the double-binary code from N mod 7 (1 to 6) and S0. Rows 0 and
  // 7 have no circulation state and give 0.
  function automatic logic [2:0] circulation_state(logic [2:0] n_mod7, logic [2:0] s0);
    logic [7:0][7:0][2:0] table_sc;
    table_sc[0] = '0;
    table_sc[1] = {3'd5, 3'd3, 3'd1, 3'd7, 3'd2, 3'd4, 3'd6, 3'd0};
    table_sc[2] = {3'd1, 3'd2, 3'd6, 3'd5, 3'd4, 3'd7, 3'd3, 3'd0};
    table_sc[3] = {3'd4, 3'd1, 3'd7, 3'd2, 3'd6, 3'd3, 3'd5, 3'd0};
    table_sc[4] = {3'd3, 3'd7, 3'd2, 3'd6, 3'd5, 3'd1, 3'd4, 3'd0};
    table_sc[5] = {3'd6, 3'd4, 3'd3, 3'd1, 3'd7, 3'd5, 3'd2, 3'd0};
    table_sc[6] = {3'd2, 3'd5, 3'd4, 3'd3, 3'd1, 3'd6, 3'd7, 3'd0};
    table_sc[7] = '0;
    return table_sc[n_mod7][s0];
  endfunction

  // Detail codes of DMA errors and TIMEOUT
  typedef enum logic [7:0] {
    PhaseNone = 8'h00,
    PhaseDescriptor = 8'h01,
    PhaseRecordRead = 8'h02,
    PhaseLlrRead = 8'h03,
    PhasePayloadRead = 8'h04,
    PhaseOutputWrite = 8'h05,
    PhaseRecordWrite = 8'h06,
    PhaseEncodedWrite = 8'h07,
    PhaseDecode = 8'h08,
    PhaseEncode = 8'h09,
    PhaseSoftOutput = 8'h0A
  } phase_e;

  typedef struct packed {
    logic [IlWidth-1:0] p;
    logic [3:0][IlWidth-1:0] q;
  } il_entry_t;

  // Descriptor as it lies in memory, word 0 in the low bits
  typedef struct packed {
    logic [5:0][31:0] reserved;
    logic [15:0] soft_addr_rsvd;
    logic [15:0] soft_addr_hi;
    logic [31:0] soft_addr_lo;
    logic [15:0] out_addr_rsvd;
    logic [15:0] out_addr_hi;
    logic [31:0] out_addr_lo;
    logic [15:0] in_addr_rsvd;
    logic [15:0] in_addr_hi;
    logic [31:0] in_addr_lo;
    logic [15:0] seq;
    logic [7:0] w3_rsvd;
    logic [PidWidth-1:0] pid;
    logic [16:0] w2_rsvd;
    logic [EWidth-1:0] e;
    logic [15:0] tag;
    logic [1:0] w1_rsvd;
    logic [KWidth-1:0] k;
    logic [3:0] w0_rsvd_hi;
    logic [3:0] rv;
    logic [2:0] w0_rsvd_mid;
    logic [4:0] max_iter;
    logic w0_rsvd_lo;
    logic export_soft;
    logic log_map;
    logic code;
    logic early_term;
    logic ndi;
    logic harq;
    logic combine;
    logic [7:0] opcode;
  } desc_t;

  // Completion record as it lies in memory, word 0 in the low bits
  typedef struct packed {
    logic [4:0][31:0] reserved;
    logic [7:0] w2_rsvd;
    logic [23:0] crc_rem;
    logic [3:0] w1_rsvd;
    logic [RingIndexWidth-1:0] index;
    logic [15:0] tag;
    logic [7:0] half_iters;
    logic [7:0] detail;
    logic [7:0] flags;
    logic [7:0] status;
  } cpl_t;

  // Validated job, as the scheduler hands it to the units
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [QueueWidth-1:0] qid;
    logic [RingIndexWidth-1:0] index;
    logic [15:0] tag;
    opcode_e opcode;
    code_e code;
    logic log_map;
    logic export_soft;
    logic combine;
    logic harq;
    logic ndi;
    logic early_term;
    logic [4:0] max_iter;
    logic [1:0] rv;
    logic [KWidth-1:0] k;
    logic [EWidth-1:0] e;
    logic [PidWidth-1:0] pid;
    logic [SeqWidth-1:0] seq;
    logic [AddrWidth-1:0] in_addr;
    logic [AddrWidth-1:0] out_addr;
    logic [AddrWidth-1:0] soft_addr;
    il_entry_t entry;
    logic entry_cf;
  } job_t;

  // Global configuration from the register block
  typedef struct packed {
    logic enable;
    logic [WdogWidth-1:0] wdog_limit;
    logic [AddrWidth-1:0] sb_base;
    logic [31:0] sb_stride;
  } cfg_t;

  // Register map, byte offsets
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCaps = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegWdogLimit = 16'h0010;
  localparam logic [15:0] RegSbBaseLo = 16'h0014;
  localparam logic [15:0] RegSbBaseHi = 16'h0018;
  localparam logic [15:0] RegSbStride = 16'h001C;
  localparam logic [15:0] RegTblIndex = 16'h0020;
  localparam logic [15:0] RegTblP = 16'h0024;
  localparam logic [15:0] RegTblQ01 = 16'h0028;
  localparam logic [15:0] RegTblQ23 = 16'h002C;
  localparam logic [15:0] RegTblCommit = 16'h0030;
  localparam logic [15:0] RegTblRdP = 16'h0034;
  localparam logic [15:0] RegTblRdQ01 = 16'h0038;
  localparam logic [15:0] RegTblRdQ23 = 16'h003C;
  localparam logic [15:0] RegWrDrain = 16'h0040;

  localparam logic [15:0] QueuePageBase = 16'h0100;
  localparam logic [15:0] QueuePageStride = 16'h0100;
  localparam logic [7:0] QrDqBaseLo = 8'h00;
  localparam logic [7:0] QrDqBaseHi = 8'h04;
  localparam logic [7:0] QrDqSize = 8'h08;
  localparam logic [7:0] QrDqHead = 8'h0C;
  localparam logic [7:0] QrDqTail = 8'h10;
  localparam logic [7:0] QrCqBaseLo = 8'h14;
  localparam logic [7:0] QrCqBaseHi = 8'h18;
  localparam logic [7:0] QrCqSize = 8'h1C;
  localparam logic [7:0] QrCqProd = 8'h20;
  localparam logic [7:0] QrCqCons = 8'h24;
  localparam logic [7:0] QrPrio = 8'h28;
  localparam logic [7:0] QrCoalCount = 8'h2C;
  localparam logic [7:0] QrCoalTimer = 8'h30;
  localparam logic [7:0] QrCtrl = 8'h34;
  localparam logic [7:0] QrStatus = 8'h38;
  localparam logic [7:0] QrIntCause = 8'h3C;
  localparam logic [7:0] QrIntMask = 8'h40;

  localparam logic [31:0] BlockId = 32'h5746_4543;

endpackage

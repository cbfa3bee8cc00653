// Rimini-IOCB shared definitions

// Each unit uses a subset of the shared parameters
/* verilator lint_off UNUSEDPARAM */
package rim_pkg;

  // Build parameters
  localparam bit IsLarge = rim_cfg_pkg::IsLarge;
  localparam int unsigned DataWidth = rim_cfg_pkg::DataWidth;
  localparam int unsigned NumTrackers = rim_cfg_pkg::NumTrackers;
  localparam int unsigned ReservedReadTrackers = rim_cfg_pkg::ReservedReadTrackers;
  localparam int unsigned ReservedWriteTrackers = rim_cfg_pkg::ReservedWriteTrackers;
  localparam int unsigned NumStreams = rim_cfg_pkg::NumStreams;
  localparam int unsigned NumBanks = rim_cfg_pkg::NumBanks;
  localparam int unsigned NumWriteBursts = rim_cfg_pkg::NumWriteBursts;
  localparam int unsigned NumReadBursts = rim_cfg_pkg::NumReadBursts;

  // AXI port
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned IdWidth = 8;
  localparam int unsigned LenWidth = 8;
  localparam int unsigned SizeWidth = 3;
  localparam int unsigned BurstWidth = 2;
  localparam int unsigned AtopWidth = 6;
  localparam int unsigned RespWidth = 2;
  localparam int unsigned AxiStreamWidth = 6;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned BeatWords = DataWidth / 64;

  // Lines and words
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned LineWidth = LineBytes * 8;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerLine = LineWidth / WordWidth;
  localparam int unsigned CheckWidth = 8;
  localparam int unsigned CodeWidth = WordWidth + CheckWidth;
  localparam int unsigned BeatsPerLine = LineWidth / DataWidth;
  localparam int unsigned PagePieces = 4096 / LineBytes;
  localparam int unsigned PieceIndexWidth = $clog2(PagePieces);
  localparam int unsigned PieceCountWidth = PieceIndexWidth + 1;
  localparam int unsigned OperandBytes = 32;
  localparam int unsigned OperandWidth = OperandBytes * 8;

  // Trackers, streams and records
  localparam int unsigned TrkIdxWidth = $clog2(NumTrackers);
  localparam int unsigned GenWidth = 2;
  localparam int unsigned NumGens = 1 << GenWidth;
  localparam int unsigned TagWidth = GenWidth + TrkIdxWidth;
  localparam int unsigned StreamWidth = $clog2(NumStreams);
  localparam int unsigned WrBurstIdWidth = $clog2(NumWriteBursts);
  localparam int unsigned RdBurstIdWidth = $clog2(NumReadBursts);

  // Coherent port
  localparam int unsigned NumHomes = 8;
  localparam int unsigned HomeWidth = $clog2(NumHomes);
  localparam int unsigned TxnIdWidth = 10;
  localparam int unsigned ReqFlitWidth = 128;
  localparam int unsigned RspFlitWidth = 64;
  localparam int unsigned SnpFlitWidth = 64;
  localparam int unsigned DatHeaderWidth = 64;
  localparam int unsigned DatMaskWidth = 64;
  localparam int unsigned DatFlitWidth = DatHeaderWidth + DatMaskWidth + DataWidth;
  localparam int unsigned FlitSlots = 2;
  localparam int unsigned ReqParityWidth = ReqFlitWidth / 64;
  localparam int unsigned RspParityWidth = RspFlitWidth / 64;
  localparam int unsigned SnpParityWidth = SnpFlitWidth / 64;
  localparam int unsigned DatParityWidth = DatFlitWidth / 64;
  localparam int unsigned SnoopQueueDepth = 4;
  localparam int unsigned RspRxDepth = 8;
  localparam int unsigned DatRxDepth = 8;
  localparam int unsigned SnoopReserveCredits = 2;
  localparam int unsigned LossEscalateCount = 4;
  localparam int unsigned SnoopAnswerBound = 16;

  // Allocation fairness
  localparam int unsigned WriteStarveLimit = 4;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = ApbDataWidth / 8;
  localparam int unsigned ApbProtWidth = 3;

  // Programmable timeouts
  localparam int unsigned TimeoutBaseWidth = 16;
  localparam int unsigned DrainTimeoutWidth = 16;

  // Scalar types
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [LineOffsetWidth-1:0] line_offset_t;
  typedef logic [IdWidth-1:0] axi_id_t;
  typedef logic [LenWidth-1:0] axi_len_t;
  typedef logic [SizeWidth-1:0] axi_size_t;
  typedef logic [AtopWidth-1:0] axi_atop_t;
  typedef logic [DataWidth-1:0] beat_data_t;
  typedef logic [StrbWidth-1:0] beat_strb_t;
  typedef logic [BeatWords-1:0] beat_poison_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [WordsPerLine-1:0] line_poison_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [CodeWidth-1:0] code_word_t;
  typedef logic [OperandWidth-1:0] operand_data_t;
  typedef logic [OperandBytes/8-1:0] operand_poison_t;
  typedef logic [TrkIdxWidth-1:0] trk_idx_t;
  typedef logic [TrkIdxWidth:0] trk_count_t;
  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [StreamWidth-1:0] stream_t;
  typedef logic [WrBurstIdWidth-1:0] wr_burst_id_t;
  typedef logic [RdBurstIdWidth-1:0] rd_burst_id_t;
  typedef logic [PieceIndexWidth-1:0] piece_index_t;
  typedef logic [PieceCountWidth-1:0] piece_count_t;
  typedef logic [HomeWidth-1:0] home_t;
  typedef logic [TxnIdWidth-1:0] txn_id_t;
  typedef logic [NumTrackers-1:0] trk_vec_t;
  typedef logic [NumStreams-1:0] stream_vec_t;
  typedef logic [TimeoutBaseWidth-1:0] timeout_base_t;
  typedef logic [DrainTimeoutWidth-1:0] drain_timeout_t;

  // Tag on the mesh
  typedef struct packed {
    gen_t gen;
    trk_idx_t idx;
  } tag_t;

  // AXI
  typedef enum logic [BurstWidth-1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10
  } axi_burst_e;

  typedef enum logic [RespWidth-1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef struct packed {
    logic no_snoop;
    logic id_ordered;
    logic relaxed;
    logic [AxiStreamWidth-1:0] stream;
  } axi_user_t;

  localparam int unsigned AxiUserWidth = $bits(axi_user_t);

  typedef enum logic [2:0] {
    ATOM_ADD  = 3'd0,
    ATOM_CLR  = 3'd1,
    ATOM_EOR  = 3'd2,
    ATOM_SET  = 3'd3,
    ATOM_SMAX = 3'd4,
    ATOM_SMIN = 3'd5,
    ATOM_UMAX = 3'd6,
    ATOM_UMIN = 3'd7
  } atom_op_e;

  // AWATOP layout
  localparam int unsigned AtopTypeWidth = 2;

  // Atomic types in AWATOP[5:4]
  localparam logic [AtopTypeWidth-1:0] AtopNone = 2'b00;
  localparam logic [AtopTypeWidth-1:0] AtopStore = 2'b01;
  localparam logic [AtopTypeWidth-1:0] AtopLoad = 2'b10;
  localparam logic [AtopTypeWidth-1:0] AtopSwapCompare = 2'b11;

  // Whole AWATOP values of the swap and compare
  localparam axi_atop_t AtopSwap = 6'b110000;
  localparam axi_atop_t AtopCompare = 6'b110001;

  typedef struct packed {
    logic [AtopTypeWidth-1:0] atomic_type;
    logic big_endian;
    atom_op_e op;
  } axi_atop_fields_t;

  // Atomic type of an AWATOP
  // The endianness and operation bits are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AtopTypeWidth-1:0] atop_type_of(axi_atop_t atop);
    axi_atop_fields_t fields;
    fields = axi_atop_fields_t'(atop);
    return fields.atomic_type;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Loads, swaps and compares return the original value
  function automatic logic atop_returns_data(axi_atop_t atop);
    return (atop_type_of(atop) == AtopLoad) || (atop_type_of(atop) == AtopSwapCompare);
  endfunction

  // Coherent port home selection
  // Fold the whole line address into the home number
  function automatic home_t home_of(line_addr_t line_addr);
    home_t home;
    home = '0;
    for (int unsigned part = 0; part < LineAddrWidth / HomeWidth; part++) begin
      home = home ^ line_addr[HomeWidth*part+:HomeWidth];
    end
    return home;
  endfunction

  // REQ channel messages
  typedef enum logic [2:0] {
    REQ_READ_ONCE       = 3'd0,
    REQ_READ_UNIQUE     = 3'd1,
    REQ_MAKE_UNIQUE     = 3'd2,
    REQ_WRITE_BACK_FULL = 3'd3,
    REQ_EVICT           = 3'd4,
    REQ_WRITE_PTL       = 3'd5
  } req_opcode_e;

  typedef struct packed {
    logic valid;
    req_opcode_e opcode;
    logic credited;
    home_t home;
    txn_id_t txn_id;
    line_addr_t line_addr;
  } req_msg_t;

  localparam int unsigned ReqMsgWidth = $bits(req_msg_t);
  localparam int unsigned ReqPadWidth = ReqFlitWidth - 2 * ReqMsgWidth;

  typedef struct packed {
    logic [ReqPadWidth-1:0] reserved;
    req_msg_t [1:0] slot;
  } req_payload_t;

  typedef struct packed {
    logic [ReqParityWidth-1:0] parity;
    req_payload_t payload;
  } req_flit_t;

  // RSP channel messages, both directions
  typedef enum logic [2:0] {
    RSP_COMP         = 3'd0,
    RSP_COMP_DBID    = 3'd1,
    RSP_RETRY_ACK    = 3'd2,
    RSP_CREDIT_GRANT = 3'd3,
    RSP_COMP_ACK     = 3'd4,
    RSP_SNP_RESP     = 3'd5
  } rsp_opcode_e;

  typedef enum logic [1:0] {
    RESP_OK    = 2'd0,
    RESP_DERR  = 2'd1,
    RESP_NDERR = 2'd2
  } resp_err_e;

  typedef struct packed {
    logic valid;
    rsp_opcode_e opcode;
    resp_err_e err;
    home_t home;
    txn_id_t txn_id;
  } rsp_msg_t;

  localparam int unsigned RspMsgWidth = $bits(rsp_msg_t);
  localparam int unsigned RspPadWidth = RspFlitWidth - 2 * RspMsgWidth;

  typedef struct packed {
    logic [RspPadWidth-1:0] reserved;
    rsp_msg_t [1:0] slot;
  } rsp_payload_t;

  typedef struct packed {
    logic [RspParityWidth-1:0] parity;
    rsp_payload_t payload;
  } rsp_flit_t;

  // SNP channel messages
  typedef enum logic [1:0] {
    SNP_SHARED        = 2'd0,
    SNP_UNIQUE        = 2'd1,
    SNP_CLEAN_INVALID = 2'd2,
    SNP_MAKE_INVALID  = 2'd3
  } snp_opcode_e;

  typedef struct packed {
    logic valid;
    snp_opcode_e opcode;
    home_t home;
    txn_id_t txn_id;
    line_addr_t line_addr;
  } snp_msg_t;

  localparam int unsigned SnpPadWidth = SnpFlitWidth - $bits(snp_msg_t);

  typedef struct packed {
    logic [SnpPadWidth-1:0] reserved;
    snp_msg_t msg;
  } snp_payload_t;

  typedef struct packed {
    logic [SnpParityWidth-1:0] parity;
    snp_payload_t payload;
  } snp_flit_t;

  // DAT channel messages
  typedef enum logic [2:0] {
    DAT_COMP_DATA         = 3'd0,
    DAT_SNP_RESP_DATA     = 3'd1,
    DAT_WRITE_BACK        = 3'd2,
    DAT_WRITE_BACK_CANCEL = 3'd3,
    DAT_WRITE_PTL         = 3'd4
  } dat_opcode_e;

  typedef struct packed {
    dat_opcode_e opcode;
    resp_err_e err;
    home_t home;
    txn_id_t txn_id;
    logic beat;
    line_poison_t poison;
  } dat_header_t;

  localparam int unsigned DatPadWidth = DatHeaderWidth - $bits(dat_header_t);

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [DatMaskWidth-1:0] byte_mask;
    logic [DatPadWidth-1:0] reserved;
    dat_header_t header;
  } dat_payload_t;

  typedef struct packed {
    logic [DatParityWidth-1:0] parity;
    dat_payload_t payload;
  } dat_flit_t;

  // Whole-line DAT message inside the bridge
  typedef struct packed {
    dat_header_t  header;
    line_mask_t   byte_mask;
    line_poison_t poison;
    line_data_t   data;
  } dat_line_t;

  // Piece classes
  typedef enum logic [1:0] {
    KIND_WRITE_FULL    = 2'd0,
    KIND_WRITE_PARTIAL = 2'd1,
    KIND_ATOMIC        = 2'd2,
    KIND_READ          = 2'd3
  } piece_kind_e;

  typedef enum logic [1:0] {
    ORDER_ORDERED    = 2'd0,
    ORDER_RELAXED    = 2'd1,
    ORDER_ID_ORDERED = 2'd2
  } order_class_e;

  // Write and atomic piece, intake to tracker
  typedef struct packed {
    line_addr_t line_addr;
    piece_kind_e kind;
    order_class_e order_class;
    stream_t stream;
    axi_id_t id;
    wr_burst_id_t burst;
    rd_burst_id_t rd_burst;
    logic returns_data;
  } wr_piece_t;

  // Write piece payload, intake to line buffer
  typedef struct packed {
    line_mask_t   byte_mask;
    line_poison_t poison;
    line_data_t   data;
  } piece_data_t;

  // Atomic operands, intake to ALU
  typedef struct packed {
    axi_atop_t atop;
    axi_size_t size;
    line_offset_t offset;
    operand_data_t data;
    operand_poison_t poison;
  } atom_operand_t;

  // Read piece, intake to tracker
  typedef struct packed {
    line_addr_t line_addr;
    stream_t stream;
    axi_id_t id;
    rd_burst_id_t burst;
    piece_index_t piece;
  } rd_piece_t;

  // Allocation broadcast
  typedef struct packed {
    trk_idx_t idx;
    line_addr_t line_addr;
    piece_kind_e kind;
    order_class_e order_class;
    stream_t stream;
    axi_id_t id;
    wr_burst_id_t wr_burst;
    rd_burst_id_t rd_burst;
    piece_index_t piece;
    logic returns_data;
    logic chained;
    logic released;
  } alloc_t;

  // Write burst record, intake to order
  typedef struct packed {
    axi_id_t id;
    stream_t stream;
    piece_count_t pieces;
    logic error;
  } wr_burst_t;

  // Read burst record, intake to read return
  typedef struct packed {
    axi_id_t id;
    addr_t addr;
    axi_len_t len;
    axi_size_t size;
    axi_burst_e burst;
    piece_count_t pieces;
    logic atomic;
    logic error;
  } rd_burst_t;

  // Order grants to trackers
  typedef enum logic [1:0] {
    GRANT_COMMIT       = 2'd0,
    GRANT_START        = 2'd1,
    GRANT_READ_RELEASE = 2'd2,
    GRANT_FAIL         = 2'd3
  } grant_kind_e;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    grant_kind_e kind;
  } order_grant_t;

  // Tracker done and fail events to order
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    logic error;
  } trk_event_t;

  // Tracker states
  typedef enum logic [3:0] {
    TRK_FREE       = 4'd0,
    TRK_CHAINED    = 4'd1,
    TRK_WAIT_ORDER = 4'd2,
    TRK_REQUEST    = 4'd3,
    TRK_WAIT_GRANT = 4'd4,
    TRK_RETRY_WAIT = 4'd5,
    TRK_FILL       = 4'd6,
    TRK_OWNED      = 4'd7,
    TRK_ATOMIC     = 4'd8,
    TRK_COMMITTED  = 4'd9,
    TRK_WRITE_BACK = 4'd10,
    TRK_WB_DATA    = 4'd11,
    TRK_READ_DATA  = 4'd12,
    TRK_WRITE_PTL  = 4'd13,
    TRK_EVICT      = 4'd14,
    TRK_DONE       = 4'd15
  } trk_state_e;

  // Snoop decisions
  typedef enum logic [1:0] {
    SNOOP_NOT_HELD = 2'd0,
    SNOOP_RELEASE = 2'd1,
    SNOOP_SUPPLY = 2'd2,
    SNOOP_SUPPLY_WB_SENT = 2'd3
  } snoop_result_e;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
  } trk_ref_t;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    snoop_result_e result;
  } snoop_decision_t;

  // Snoop lookup result, snoop unit to tracker
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    home_t home;
    txn_id_t txn_id;
  } snoop_hit_t;

  // Fabric data commands, tracker to line buffer and read return
  typedef enum logic [1:0] {
    FILL_FULL  = 2'd0,
    FILL_MERGE = 2'd1,
    FILL_DROP  = 2'd2
  } fill_mode_e;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    fill_mode_e mode;
    logic data_error;
  } fill_cmd_t;

  typedef enum logic [1:0] {
    RD_STATUS_OK     = 2'd0,
    RD_STATUS_POISON = 2'd1,
    RD_STATUS_SLVERR = 2'd2
  } rd_status_e;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    rd_status_e status;
    logic bypass;
  } rd_data_cmd_t;

  // Line buffer read requests with a DAT header
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    dat_header_t header;
  } lbuf_dat_read_t;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
  } lbuf_read_t;

  typedef struct packed {
    line_poison_t poison;
    line_data_t   data;
  } line_word_t;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    line_poison_t poison;
    line_data_t data;
  } lbuf_write_t;

  // Error events to the register block
  typedef enum logic [3:0] {
    ERR_NONE            = 4'd0,
    ERR_AXI_PROTOCOL    = 4'd1,
    ERR_NDERR           = 4'd2,
    ERR_DERR            = 4'd3,
    ERR_WRITE_TIMEOUT   = 4'd4,
    ERR_READ_TIMEOUT    = 4'd5,
    ERR_WB_TIMEOUT      = 4'd6,
    ERR_ECC_CORRECTED   = 4'd7,
    ERR_ECC_UNCORRECTED = 4'd8,
    ERR_LINK_PARITY     = 4'd9,
    ERR_LINK_PROTOCOL   = 4'd10,
    ERR_LATE_RESPONSE   = 4'd11,
    ERR_PARKED          = 4'd12,
    ERR_LOST_LINE       = 4'd13
  } err_code_e;

  typedef struct packed {
    logic valid;
    err_code_e code;
    stream_t stream;
    logic [TrkIdxWidth-1:0] idx;
    line_addr_t line_addr;
  } err_event_t;

  // Line buffer ECC counts of one cycle
  localparam int unsigned EccCountWidth = $clog2(NumBanks + 1);

  typedef logic [EccCountWidth-1:0] ecc_count_t;

  typedef struct packed {
    ecc_count_t corrected;
    ecc_count_t uncorrected;
    ecc_count_t dropped;
  } ecc_counts_t;

  // Link state
  typedef enum logic [2:0] {
    LINK_DOWN       = 3'd0,
    LINK_ACTIVATING = 3'd1,
    LINK_UP         = 3'd2,
    LINK_DRAIN      = 3'd3,
    LINK_DEACTIVATE = 3'd4,
    LINK_RESET      = 3'd5
  } link_state_e;

  typedef struct packed {
    logic hold_down;
    logic drain_request;
    drain_timeout_t drain_timeout;
  } link_control_t;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegBuild = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegControl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegLinkControl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegLinkStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegTimeoutBase = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegParkedThreshold = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegParkedCount = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegFirstError = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegFirstErrorAddrLow = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegFirstErrorAddrHigh = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegErrorOverflow = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegEccCorrected = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegEccUncorrected = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegLateResponses = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegFenceLow = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegFenceHigh = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegFenceClearLow = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegFenceClearHigh = 12'h05C;

  localparam logic [ApbDataWidth-1:0] BlockId = 32'h52494D31;

endpackage
/* verilator lint_on UNUSEDPARAM */

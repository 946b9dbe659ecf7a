// Internal types of the list decoder core.
package hps_scl_pkg;
  import hps_pkg::*;

  // TREE AND DATAPATH SIZES
  localparam int unsigned StageNum = NLog2Max;  // stages below the root, 0..8
  localparam int unsigned StageW = NLog2W;
  localparam int unsigned LaneNum = PePerPath;
  localparam int unsigned LaneLog2 = $clog2(LaneNum);
  localparam int unsigned RowNum = NMax / LaneNum;  // channel rows
  localparam int unsigned RowW = $clog2(RowNum);
  localparam int unsigned LeafW = NAddrW + 1;  // leaf index up to N
  localparam int unsigned BetaW = NMax / 2;  // widest partial sum below the root
  localparam int unsigned PenaltyW = LlrW - 1 + LaneLog2;  // one row of Rate-0 penalties
  localparam int unsigned KMaxIl = KMax;  // entries of the CRC interleaver pattern
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;  // gCRC24C without the x^24 term
  localparam int unsigned InfoCountW = LaneLog2 + 1;  // information bits of a node, 0..32
  localparam int unsigned ForkNum = 8;  // least reliable positions kept per path
  localparam int unsigned ForkW = $clog2(ForkNum);
  localparam int unsigned MagW = LlrW - 1;
  localparam int unsigned ForkPenaltyW = MagW + 1;
  localparam int unsigned WaitW = 6;

  // DECIDED BIT STORE
  // Payload bit a_p is kept at A - 1 - p, so that its syndrome column does not
  // depend on A. CRC bit p_i is kept at CrcBase + i.
  localparam int unsigned StoreW = KMax;
  localparam int unsigned CrcBase = AMax;

  typedef logic [LaneNum-1:0][LlrW-1:0] llr_row_t;
  typedef logic [LaneNum-1:0] ps_row_t;
  typedef logic [StageNum-1:0][PathW-1:0] ptr_row_t;

  typedef logic [StoreW-1:0] store_t;

  // NODE LIST
  typedef enum logic [2:0] {
    NodeBit   = 3'd0,  // single information bit
    NodeRate0 = 3'd1,  // all frozen
    NodeRep   = 3'd2,  // all frozen but the last
    NodeRate1 = 3'd3,  // all information
    NodeSpc   = 3'd4,  // all information but the first
    NodePc    = 3'd5   // UCI parity-check leaf, stepped like a Rate-0 leaf
  } node_kind_e;

  typedef struct packed {
    node_kind_e kind;
    logic [StageW-1:0] stage;
    logic [NAddrW-1:0] leaf;  // first leaf
    logic last;  // ends at leaf N - 1
    logic [KW-1:0] first_info;  // information index of the first information leaf
    logic [InfoCountW-1:0] info_count;
    logic [2:0] residue;  // first leaf mod 5
    logic [2:0] last_residue;  // last leaf mod 5
  } node_t;

  // DATAPATH STEP, ONE ROW OF ONE STAGE
  typedef enum logic [1:0] {
    SrcArray   = 2'd0,
    SrcChannel = 2'd1,
    SrcBypass  = 2'd2,
    SrcRoot    = 2'd3   // the channel rows passed through, for a node that is the whole tree
  } step_src_e;

  typedef enum logic [2:0] {
    SinkStore = 3'd0,
    SinkRate0 = 3'd1,
    SinkLeaf  = 3'd2,
    SinkRep   = 3'd3,
    SinkFork  = 3'd4
  } step_sink_e;

  typedef struct packed {
    logic valid;
    logic g;
    step_src_e src;
    step_sink_e sink;
    logic [StageW-1:0] stage;  // output stage
    logic [RowW-1:0] row;  // output row
  } step_t;

  // PARTIAL SUM COMBINE, FROM A FINISHED NODE UP TO A LEFT CHILD
  typedef struct packed {
    logic valid;
    logic decided;  // node beta is the path's node bits, else all zero
    logic [StageW-1:0] low;
    logic [StageW-1:0] high;
  } combine_t;

  // INFORMATION WINDOW OF A NODE IN THE DECIDED BIT STORE
  typedef struct packed {
    store_t hit;  // store bit written by the node
    logic [StoreW-1:0][LaneLog2-1:0] offset;  // its information bit within the node
    logic [CrcUnmasked-1:0] unmasked;  // p_i decided by the node
  } window_t;

  // HELPERS
  function automatic logic [RowW-1:0] stage_rows(input logic [StageW-1:0] stage);
    return (stage > StageW'(LaneLog2)) ? RowW'(1) << (stage - StageW'(LaneLog2)) : RowW'(1);
  endfunction

  // Source rows of a step: an output stage of one row reads row 0, wider
  // stages read row r and row r + rows(stage) of the source.
  function automatic logic [RowW-1:0] read_row_a(input logic [StageW-1:0] stage,
                                                 input logic [RowW-1:0] row);
    return (stage >= StageW'(LaneLog2)) ? row : '0;
  endfunction

  function automatic logic [RowW-1:0] read_row_b(input logic [StageW-1:0] stage,
                                                 input logic [RowW-1:0] row);
    return (stage >= StageW'(LaneLog2)) ? row + stage_rows(stage) : '0;
  endfunction

  function automatic logic [StageW-1:0] trailing_zeros(input logic [LeafW-1:0] value);
    logic [StageW-1:0] count;
    count = StageW'(LeafW);
    for (int bit_index = LeafW - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) count = StageW'(bit_index);
    end
    return count;
  endfunction

  function automatic logic [CrcW-1:0] crc_zero_step(input logic [CrcW-1:0] state);
    return {state[CrcW-2:0], 1'b0} ^ (state[CrcW-1] ? CrcPoly : '0);
  endfunction

  // Syndrome column of store bit z < AMax, S^z(poly)
  function automatic logic [AMax-1:0][CrcW-1:0] payload_columns();
    logic [AMax-1:0][CrcW-1:0] columns;
    logic [CrcW-1:0] state;
    state = CrcPoly;
    for (int z = 0; z < AMax; z++) begin
      columns[z] = state;
      state = crc_zero_step(state);
    end
    return columns;
  endfunction

  // Register after the 24 leading ones and A zero steps, by A
  function automatic logic [AMax:0][CrcW-1:0] start_constants();
    logic [AMax:0][CrcW-1:0] constants;
    logic [CrcW-1:0] state;
    state = '0;
    for (int step = 0; step < CrcW; step++) begin
      state = {state[CrcW-2:0], 1'b0} ^ (state[CrcW-1] ? '0 : CrcPoly);
    end
    for (int a = 0; a <= AMax; a++) begin
      constants[a] = state;
      state = crc_zero_step(state);
    end
    return constants;
  endfunction

  // UCI REGISTERS
  // A path keeps the XOR of its information bits u_m by m mod 5, so a
  // parity-check bit at leaf n reads entry n mod 5. The CRC register runs
  // over the same bits in decode order with a zero start.
  localparam int unsigned ParityW = 5;
  localparam int unsigned UciCrcW = UciCrcLongW;
  localparam logic [UciCrcW-1:0] UciCrc6Poly = 11'h021;  // D^6 + D^5 + 1 without D^6
  localparam logic [UciCrcW-1:0] UciCrc11Poly = 11'h621;  // D^11 + D^10 + D^9 + D^5 + 1
  localparam int unsigned PickChunks = NMax / LaneNum;  // payload walk, 32 positions a cycle
  localparam int unsigned PickChunkW = $clog2(PickChunks);
  localparam int unsigned PickCountW = LaneLog2 + 1;

  function automatic logic [2:0] add_mod5(input logic [2:0] a, input logic [2:0] b);
    logic [3:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= 4'd5) ? 3'(sum - 4'd5) : sum[2:0];
  endfunction

  // 2^s mod 5, which repeats every four stages
  function automatic logic [2:0] size_mod5(input logic [1:0] stage);
    case (stage)
      2'd0: return 3'd1;
      2'd1: return 3'd2;
      2'd2: return 3'd4;
      default: return 3'd3;
    endcase
  endfunction

  function automatic logic [UciCrcW-1:0] uci_crc_step(input logic [UciCrcW-1:0] state,
                                                      input logic long_crc, input logic value);
    logic [UciCrcW-1:0] next;
    logic feedback;
    if (long_crc) begin
      feedback = state[UciCrcW-1] ^ value;
      next = {state[UciCrcW-2:0], 1'b0} ^ (feedback ? UciCrc11Poly : '0);
    end else begin
      feedback = state[5] ^ value;
      next = UciCrcW'({state[4:0], 1'b0}) ^ (feedback ? UciCrc6Poly : '0);
    end
    return next;
  endfunction

  // Register bit i after m steps with a zero input, one column per bit
  function automatic logic [UciCrcW-1:0][UciCrcW-1:0] uci_crc_advance(input int steps,
                                                                      input logic long_crc);
    logic [UciCrcW-1:0][UciCrcW-1:0] columns;
    for (int i = 0; i < UciCrcW; i++) begin
      logic [UciCrcW-1:0] state;
      state = '0;
      if (long_crc || i < 6) state[i] = 1'b1;
      for (int step = 0; step < steps; step++) state = uci_crc_step(state, long_crc, 1'b0);
      columns[i] = state;
    end
    return columns;
  endfunction

  // Register change of a one fed at window position p, the last bit at 31
  function automatic logic [LaneNum-1:0][UciCrcW-1:0] uci_crc_feed(input logic long_crc);
    logic [LaneNum-1:0][UciCrcW-1:0] columns;
    for (int p = 0; p < LaneNum; p++) begin
      logic [UciCrcW-1:0] state;
      state = uci_crc_step('0, long_crc, 1'b1);
      for (int step = p; step < LaneNum - 1; step++) state = uci_crc_step(state, long_crc, 1'b0);
      columns[p] = state;
    end
    return columns;
  endfunction

  localparam logic [AMax-1:0][CrcW-1:0] PayloadColumns = payload_columns();
  localparam logic [AMax:0][CrcW-1:0] StartConstants = start_constants();

endpackage

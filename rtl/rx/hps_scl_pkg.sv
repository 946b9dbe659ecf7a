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
  localparam int unsigned GroupNum = 4;  // partial sums of a row
  localparam int unsigned GroupW = LlrW - 1 + $clog2(LaneNum / GroupNum);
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
    NodeSpc   = 3'd4   // all information but the first
  } node_kind_e;

  typedef struct packed {
    node_kind_e kind;
    logic [StageW-1:0] stage;
    logic [NAddrW-1:0] leaf;  // first leaf
    logic last;  // ends at leaf N - 1
    logic [KW-1:0] first_info;  // information index of the first information leaf
    logic [InfoCountW-1:0] info_count;
  } node_t;

  // DATAPATH STEP, ONE ROW OF ONE STAGE
  typedef enum logic [1:0] {
    SrcArray   = 2'd0,
    SrcChannel = 2'd1,
    SrcBypass  = 2'd2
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

  localparam logic [AMax-1:0][CrcW-1:0] PayloadColumns = payload_columns();
  localparam logic [AMax:0][CrcW-1:0] StartConstants = start_constants();

endpackage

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
  localparam int unsigned CrcIndexW = $clog2(CrcUnmasked);
  localparam int unsigned KMaxIl = KMax;  // entries of the CRC interleaver pattern
  localparam int unsigned PatternW = $clog2(KMaxIl + 1);
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;  // gCRC24C without the x^24 term

  typedef logic [LaneNum-1:0][LlrW-1:0] llr_row_t;
  typedef logic [LaneNum-1:0] ps_row_t;
  typedef logic [StageNum-1:0][PathW-1:0] ptr_row_t;

  // NODE LIST
  typedef enum logic [1:0] {
    NodeBit   = 2'd0,  // single information bit
    NodeRate0 = 2'd1   // maximal all-frozen subtree
  } node_kind_e;

  typedef struct packed {
    node_kind_e kind;
    logic [StageW-1:0] stage;
    logic [NAddrW-1:0] leaf;  // first leaf
    logic last;  // ends at leaf N - 1
  } node_t;

  // DATAPATH STEP, ONE ROW OF ONE STAGE
  typedef enum logic [1:0] {
    SrcArray   = 2'd0,
    SrcChannel = 2'd1,
    SrcBypass  = 2'd2
  } step_src_e;

  typedef enum logic [1:0] {
    SinkStore = 2'd0,
    SinkRate0 = 2'd1,
    SinkLeaf  = 2'd2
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
    logic leaf_bit;  // node beta is the selected bit, else all zero
    logic [StageW-1:0] low;
    logic [StageW-1:0] high;
  } combine_t;

  // ONE INFORMATION BIT IN DECODE ORDER
  typedef struct packed {
    logic [KW-1:0] pos;  // CRC order position
    logic [CrcW-1:0] column;  // syndrome change when the bit is one
    logic unmasked;  // p_0..p_7
    logic [CrcIndexW-1:0] index;  // i of p_i
  } info_bit_t;

  // HELPERS
  function automatic logic [RowW-1:0] stage_rows(input logic [StageW-1:0] stage);
    return (stage > StageW'(LaneLog2)) ? RowW'(1) << (stage - StageW'(LaneLog2)) : RowW'(1);
  endfunction

  function automatic logic [StageW-1:0] trailing_zeros(input logic [LeafW-1:0] value);
    logic [StageW-1:0] count;
    count = StageW'(LeafW);
    for (int bit_index = LeafW - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) count = StageW'(bit_index);
    end
    return count;
  endfunction

  // Register state after 24 leading ones are fed from zero
  function automatic logic [CrcW-1:0] crc_of_ones();
    logic [CrcW-1:0] state;
    state = '0;
    for (int step = 0; step < CrcW; step++) begin
      state = {state[CrcW-2:0], 1'b0} ^ (state[CrcW-1] ? '0 : CrcPoly);
    end
    return state;
  endfunction

  function automatic logic [CrcW-1:0] crc_zero_step(input logic [CrcW-1:0] state);
    return {state[CrcW-2:0], 1'b0} ^ (state[CrcW-1] ? CrcPoly : '0);
  endfunction

endpackage

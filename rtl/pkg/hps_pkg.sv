// Sizes, register map, descriptors and transaction types shared by every unit.
package hps_pkg;

  // CODE SIZES
  // The decoder cores take N up to 1,024 for UCI; PDCCH codes stop at 512.
  localparam int unsigned NMax = 1024;
  localparam int unsigned NMin = 32;
  localparam int unsigned NLog2Max = 10;
  localparam int unsigned NLog2Min = 5;
  localparam int unsigned NLog2W = 4;
  localparam int unsigned NAddrW = 10;  // codeword position 0..1,023
  localparam int unsigned PdcchNMax = 512;
  localparam int unsigned PdcchNLog2Max = 9;  // n_max of PDCCH construction
  localparam int unsigned ListSize = 8;
  localparam int unsigned PathW = 3;
  localparam int unsigned CandNum = 2 * ListSize;  // candidates offered per split
  localparam int unsigned CandW = 4;
  localparam int unsigned PePerPath = 32;
  localparam int unsigned ChLlrW = 6;  // channel LLR, -31..+31
  localparam int unsigned LlrW = 8;  // internal LLR, -127..+127
  localparam int unsigned PmW = 10;  // path metric above the common base
  localparam int unsigned PmBaseW = 16;  // common base and full metric
  localparam int unsigned CrcW = 24;
  localparam int unsigned CrcUnmasked = 8;  // p_0..p_7 carry no RNTI
  localparam int unsigned AMin = 12;
  localparam int unsigned AMax = 140;
  localparam int unsigned AW = 8;
  localparam int unsigned KMin = AMin + CrcW;
  localparam int unsigned KMax = AMax + CrcW;
  localparam int unsigned KW = 8;

  // PDCCH RESOURCES
  localparam int unsigned AlNum = 5;  // AL 1, 2, 4, 8, 16
  localparam int unsigned AlCodeW = 3;
  localparam int unsigned CceNum = 75;
  localparam int unsigned CceW = 7;
  localparam int unsigned LlrPerCce = 108;
  localparam int unsigned EMax = 16 * LlrPerCce;
  localparam int unsigned EW = 11;
  localparam int unsigned CandPerAl = 8;  // CCE starts per AL in a search job
  localparam int unsigned CandCountW = 4;

  // UCI CODING
  // KMax and AMax above stay PDCCH sizes; UCI jobs use these.
  localparam int unsigned UciNMax = 1024;
  localparam int unsigned UciNLog2Max = 10;
  localparam int unsigned UciNAddrW = 10;
  localparam int unsigned UciAMin = 12;
  localparam int unsigned UciAMax = 1706;
  localparam int unsigned UciAW = 11;
  localparam int unsigned UciASegLong = 1013;  // two blocks from this A on
  localparam int unsigned UciASegShort = 360;  // two blocks from this A when E >= UciESeg
  localparam int unsigned UciESeg = 1088;
  localparam int unsigned UciAShortCrc = 20;  // CRC6 below, CRC11 from here
  localparam int unsigned UciCrcShortW = 6;
  localparam int unsigned UciCrcLongW = 11;
  localparam int unsigned UciPcNum = 3;  // parity-check bits for A 12 to 19
  localparam int unsigned UciPcWmLimit = 192;  // E_r - K + 3 above this adds n_PC^wm
  localparam int unsigned UciKMax = 1023;
  localparam int unsigned UciKW = 10;
  localparam int unsigned UciEMin = 18;
  localparam int unsigned UciEMax = 8192;
  localparam int unsigned UciEW = 14;
  localparam int unsigned UciTMax = 128;  // coded-bit interleaver side
  localparam int unsigned UciBlocks = 2;
  localparam int unsigned UciPayloadBits = 1728;
  localparam int unsigned UciPayloadWordW = 64;  // payload RAM word
  localparam int unsigned UciPayloadWords = UciPayloadBits / UciPayloadWordW;  // 27
  localparam int unsigned UciPayloadWordIdxW = 5;
  localparam int unsigned UciPayloadEntries = 8;
  localparam int unsigned UciPayloadIdxW = 3;
  localparam int unsigned UciPayloadRegs = UciPayloadBits / 32;  // APB staging words
  localparam int unsigned UciStoreEntries = 4;  // decode result store
  localparam int unsigned UciStoreIdxW = 2;
  localparam int unsigned UciRptPayloadBeats = 27;  // 64-bit payload beats for A = 1,706

  // PBCH CODING
  // A PBCH code is the PDCCH code of A 32 at AL 8.
  localparam int unsigned PbchA = 32;
  localparam int unsigned PbchK = PbchA + CrcW;  // 56
  localparam int unsigned PbchE = 864;
  localparam int unsigned PbchAlCode = 3;  // AL 8 geometry
  localparam int unsigned PbchWords = PbchE / 4;  // 216 bank words
  localparam int unsigned PbchMibW = 24;
  localparam int unsigned PbchSfn4W = 4;
  localparam int unsigned PbchSsbW = 6;
  localparam int unsigned PbchCellW = 10;
  localparam int unsigned PbchCellMax = 1007;
  localparam int unsigned PbchNuNum = 8;
  localparam int unsigned PbchNuW = 3;
  localparam int unsigned PbchHypCountW = 4;  // hypotheses that passed, 0..8
  localparam int unsigned PbchM4 = 29;  // payload Gold bits per v, L_max 4 or 8
  localparam int unsigned PbchM64 = 26;  // the same for L_max 64
  localparam int unsigned PbchIdxW = 5;  // payload bit index
  // Payload interleaver pattern G(0) to G(31), TS 38.212 Table 7.1.1-1
  localparam logic [PbchIdxW-1:0] PbchG[PbchA] = '{
      5'd16, 5'd23, 5'd18, 5'd17, 5'd8, 5'd30, 5'd10, 5'd6,
      5'd24, 5'd7, 5'd0, 5'd5, 5'd3, 5'd2, 5'd1, 5'd4,
      5'd9, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15, 5'd19, 5'd20,
      5'd21, 5'd22, 5'd25, 5'd26, 5'd27, 5'd28, 5'd29, 5'd31
  };

  // LLR BUFFER
  localparam int unsigned BankNum = 2;
  localparam int unsigned BankLlrs = 8192;
  localparam int unsigned LlrsPerWord = 4;
  localparam int unsigned BankWords = BankLlrs / LlrsPerWord;
  localparam int unsigned WordAddrW = 11;
  localparam int unsigned BankLlrW = 13;  // LLR index in a bank
  localparam int unsigned WordW = LlrsPerWord * ChLlrW;
  localparam int unsigned LlrReadPorts = 4;
  localparam int unsigned LlrReadLatency = 2;  // address to data, cycles

  // CONFIGURATION AND JOBS
  localparam int unsigned UeNum = 8;
  localparam int unsigned UeW = 3;
  localparam int unsigned RntiNum = 4;
  localparam int unsigned RntiW = 16;
  localparam int unsigned SizeNum = 2;
  localparam int unsigned NidW = 10;
  localparam int unsigned CinitW = 31;
  localparam int unsigned SlotW = 16;
  localparam int unsigned EpochW = 16;
  localparam int unsigned SeqW = 8;
  localparam int unsigned SnrW = 16;  // signed, 0.01 dB
  localparam int unsigned GainW = 16;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueueIdxW = 6;
  localparam int unsigned DecEntries = 128;
  localparam int unsigned DecIdxW = 7;
  localparam int unsigned HitRecords = 256;
  localparam int unsigned HitIdxW = 8;
  localparam int unsigned HitCountW = 9;
  localparam int unsigned CycleW = 16;
  localparam int unsigned CoreNum = 2;
  localparam int unsigned StrobeHoldCycles = 4;  // APB and pushes wait this long after a strobe

  // SYMBOLS AND STREAMS
  localparam int unsigned SymW = 16;
  localparam int signed QpskAmplitude = 8192;
  localparam int unsigned SymTdataW = 32;
  localparam int unsigned SymTuserW = SeqW + 1;
  localparam int unsigned LlrTdataW = 32;
  localparam int unsigned LlrTuserW = SlotW + 1;
  localparam int unsigned RptW = 64;
  localparam logic [GainW-1:0] GainReset = 16'h00F8;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegSlot = 12'h010;
  localparam logic [ApbAddrW-1:0] RegSlotLoad = 12'h014;
  localparam logic [ApbAddrW-1:0] RegEpoch = 12'h018;
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegAbort = 12'h020;
  localparam logic [ApbAddrW-1:0] RegGain = 12'h024;
  localparam logic [ApbAddrW-1:0] RegLlrDropCount = 12'h028;
  localparam logic [ApbAddrW-1:0] RegOverrunCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegLateCount = 12'h030;
  localparam logic [ApbAddrW-1:0] RegSequence = 12'h034;
  localparam logic [ApbAddrW-1:0] RegTableFullCount = 12'h038;
  localparam logic [ApbAddrW-1:0] RegHitsDroppedCount = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegGenDesc = 12'h100;  // 8 words
  localparam logic [ApbAddrW-1:0] RegGenPush = 12'h120;
  localparam logic [ApbAddrW-1:0] RegSrchDesc = 12'h140;  // 12 words
  localparam logic [ApbAddrW-1:0] RegSrchPush = 12'h170;
  localparam logic [ApbAddrW-1:0] RegUciPayload = 12'h200;  // 54 words, to 0x2D4
  localparam logic [ApbAddrW-1:0] RegShadowUe = 12'h400;  // 0x20 per UE
  localparam logic [ApbAddrW-1:0] RegActiveUe = 12'h600;  // 0x20 per UE
  localparam int unsigned GenDescWords = 8;
  localparam int unsigned SrchDescWords = 12;
  localparam int unsigned UeStride = 32;
  localparam int unsigned UeWords = 6;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4850_5301;

  // UE record word offsets
  localparam logic [ApbAddrW-1:0] UeCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] UeNrnti = 12'h004;
  localparam logic [ApbAddrW-1:0] UeRnti01 = 12'h008;
  localparam logic [ApbAddrW-1:0] UeRnti23 = 12'h00C;
  localparam logic [ApbAddrW-1:0] UeSizes = 12'h010;
  localparam logic [ApbAddrW-1:0] UeUci = 12'h014;

  // Descriptor KIND field, GEN_DESC7[31:30] and SRCH_DESC0[31:30]
  localparam int unsigned DescKindLsb = 30;
  localparam int unsigned KindW = 2;

  // IRQ_STATUS bits
  localparam int unsigned IrqPushFull = 0;
  localparam int unsigned IrqLlrDrop = 1;
  localparam int unsigned IrqLateCommit = 2;
  localparam int unsigned IrqOverrun = 3;
  localparam int unsigned IrqAddrError = 4;
  localparam int unsigned IrqTableFull = 5;
  localparam int unsigned IrqHitsDropped = 6;
  localparam int unsigned IrqW = 7;

  // STATUS CODES
  typedef enum logic [2:0] {
    StOk       = 3'd0,
    StAborted  = 3'd1,
    StOverrun  = 3'd2,
    StLate     = 3'd3,
    StInvalid  = 3'd4
  } status_e;

  typedef enum logic [1:0] {
    RmRepeat   = 2'd0,
    RmPuncture = 2'd1,
    RmShorten  = 2'd2
  } rm_mode_e;

  // Aggregation level as a code: AL = 1 << code, codes 5..7 are invalid
  typedef logic [AlCodeW-1:0] al_code_t;

  // REPORT FLAGS
  typedef struct packed {
    logic truncated;  // symbol packet cut by abort or overrun
    logic hits_dropped;  // hit RAM full
    logic table_full;  // decode table full, later candidates skipped
    logic skipped;  // candidate past CCE 74, zero size or K > E
  } rpt_flags_t;

  // UE RECORD
  typedef struct packed {
    logic valid;
    logic [NidW-1:0] n_id;
    logic [RntiW-1:0] n_rnti;
    logic [RntiNum-1:0] rnti_valid;
    logic [RntiNum-1:0][RntiW-1:0] rnti;
    logic [SizeNum-1:0][AW-1:0] size;
    logic [RntiW-1:0] uci_rnti;  // C-RNTI for UCI scrambling
    logic [NidW-1:0] uci_nid;
  } ue_cfg_t;

  // Coding mode. UCI keeps bit 31 of the descriptors, so PBCH takes code 1.
  typedef enum logic [KindW-1:0] {
    KindPdcch    = 2'd0,
    KindPbch     = 2'd1,
    KindUci      = 2'd2,
    KindReserved = 2'd3
  } kind_e;

  // PBCH FIELDS
  // L_max as a code: 0 for 4, 1 for 8, 2 for 64
  typedef enum logic [1:0] {
    Lmax4        = 2'd0,
    Lmax8        = 2'd1,
    Lmax64       = 2'd2,
    LmaxReserved = 2'd3
  } lmax_e;

  typedef struct packed {
    logic [PbchMibW-1:0] mib;  // a_0 at bit 23
    logic [PbchSfn4W-1:0] sfn4;  // the SFN's four LSBs
    logic hrf;  // half-frame bit
    logic [PbchSsbW-1:0] ssb;  // SSB index
    logic kssb;  // MSB of k_SSB
    lmax_e lmax;
    logic [PbchCellW-1:0] cell_id;  // N_ID^cell
  } pbch_gen_t;

  typedef struct packed {
    lmax_e lmax;
    logic [PbchNuNum-1:0] mask;  // nu hypotheses to try
    logic [PbchCellW-1:0] cell_id;
  } pbch_dec_t;

  // DESCRIPTORS
  // A UCI job keeps its payload in the payload RAM entry bound at the push and
  // uses a, e and llr_word; rnti, al, cce and payload are PDCCH fields. A
  // PBCH job uses llr_word and pbch and names no UE.
  typedef struct packed {
    logic [AMax-1:0] payload;  // a_0 is bit A-1
    logic [SlotW-1:0] slot;
    kind_e kind;
    logic [UciAW-1:0] a;
    logic [RntiW-1:0] rnti;
    logic [UeW-1:0] ue;
    al_code_t al;
    logic [CceW-1:0] cce;
    logic [UciEW-1:0] e;  // UCI only
    logic [WordAddrW-1:0] llr_word;  // UCI only, first bank word W
    logic [UciPayloadIdxW-1:0] pay_entry;  // UCI only
    pbch_gen_t pbch;  // PBCH only
    logic signed [SnrW-1:0] snr;
    logic noise_off;
    logic loopback;
    logic sym_out;
  } gen_desc_t;

  // A UCI decode job uses slot, ue, kind, a, e and llr_word; count and cce
  // are PDCCH fields. A PBCH decode job uses slot, kind, llr_word and pbch.
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [UeW-1:0] ue;
    kind_e kind;
    logic [UciAW-1:0] a;
    logic [UciEW-1:0] e;
    logic [WordAddrW-1:0] llr_word;
    pbch_dec_t pbch;  // PBCH only
    logic [AlNum-1:0][CandCountW-1:0] count;
    logic [AlNum-1:0][CandPerAl-1:0][CceW-1:0] cce;
  } srch_desc_t;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [EpochW-1:0] epoch;
    status_e status;
    ue_cfg_t cfg;  // snapshot read at dispatch
  } job_meta_t;

  typedef struct packed {
    job_meta_t meta;
    gen_desc_t desc;
  } gen_job_t;

  typedef struct packed {
    job_meta_t meta;
    srch_desc_t desc;
  } srch_job_t;

  // CODE CONSTRUCTION
  // Both clients, both kinds. For UCI, k is K_r and e is E_r of one block;
  // info marks the K_r positions of c and pc the parity-check positions,
  // which are not in info. A PDCCH answer has pc clear and info above 512
  // clear.
  typedef struct packed {
    kind_e kind;
    logic [UciKW-1:0] k;
    logic [UciEW-1:0] e;
  } cons_req_t;

  typedef struct packed {
    logic [NLog2W-1:0] n_log2;
    rm_mode_e mode;
    logic [NMax-1:0] info;  // information set over u positions
    logic [NMax-1:0] pc;
  } cons_rsp_t;

  typedef cons_req_t gen_cons_req_t;
  typedef cons_rsp_t gen_cons_rsp_t;

  // UCI block sizes, derived from A and E by hps_dci and carried with the job
  typedef struct packed {
    logic two_blocks;
    logic filler;  // block 0 starts with a zero filler bit
    logic long_crc;  // CRC11, else CRC6
    logic [UciKW-1:0] k;  // K_r, payload part plus CRC
    logic [UciEW-1:0] e;  // E_r
  } uci_blk_t;

  // METRIC STOP
  localparam int unsigned StopPoints = 3;
  localparam int unsigned StopKBins = 4;  // K 36..63, 64..95, 96..127, 128..164
  localparam int unsigned StopKBinW = 2;
  localparam int unsigned StopMultW = 4;
  localparam logic [PmBaseW-1:0] StopOff = 16'hFFFF;  // never fires
  localparam logic [StopPoints-1:0][StopMultW-1:0] StopSixteenths = {4'd6, 4'd4, 4'd3};
  localparam logic [ApbAddrW-1:0] RegShadowStop = 12'h800;  // 0x40 per AL code
  localparam logic [ApbAddrW-1:0] RegActiveStop = 12'hA00;
  localparam int unsigned StopAlStride = 64;
  localparam int unsigned StopBinStride = 16;  // point c at word c

  // Reset thresholds by AL code, K bin and checkpoint
  localparam logic [PmBaseW-1:0] StopReset[AlNum][StopKBins][StopPoints] = '{
      '{'{16'd50, 16'd69, 16'd69}, '{16'd35, 16'd36, 16'd36},
        '{16'd12, 16'd13, 16'd13}, '{StopOff, StopOff, StopOff}},
      '{'{16'd159, 16'd174, 16'd191}, '{16'd121, 16'd125, 16'd133},
        '{16'd75, 16'd76, 16'd76}, '{16'd54, 16'd56, 16'd57}},
      '{'{16'd427, 16'd451, 16'd471}, '{16'd309, 16'd365, 16'd379},
        '{16'd259, 16'd259, 16'd297}, '{16'd216, 16'd229, 16'd250}},
      '{'{16'd658, 16'd681, 16'd710}, '{16'd509, 16'd590, 16'd613},
        '{16'd438, 16'd438, 16'd490}, '{16'd370, 16'd388, 16'd415}},
      '{'{16'd943, 16'd968, 16'd1007}, '{16'd743, 16'd872, 16'd897},
        '{16'd633, 16'd633, 16'd705}, '{16'd529, 16'd552, 16'd596}}
  };

  typedef struct packed {
    logic [StopPoints-1:0][KW-1:0] index;  // information bit index j_c
    logic [StopPoints-1:0][PmBaseW-1:0] threshold;  // on the full metric
  } stop_cfg_t;

  // DECODE COMMAND AND RESULT
  // One UCI code block. Its E_r LLRs are bank LLRs llr_start to
  // llr_start + e - 1, descrambled from index block x e of the job's Gold
  // sequence.
  typedef struct packed {
    logic block;
    logic long_crc;  // CRC11, else CRC6
    logic [UciEW-1:0] e;  // E_r
    logic [BankLlrW-1:0] llr_start;  // 4W, or 4W + E_r for block 1
  } dec_uci_t;

  // A UCI command uses entry, generation, slot, bank, kind, c_init, uci and
  // cons; al, cce, a and stop are PDCCH fields. A PBCH hypothesis is a PDCCH
  // command of A 32 at AL 8 with c_init = N_ID^cell, its LLRs from bank LLR
  // uci.llr_start (4W) and its Gold sequence from index 864 nu.
  typedef struct packed {
    logic [DecIdxW-1:0] entry;
    logic generation;
    logic [SlotW-1:0] slot;  // search window slot, for flush by tag
    logic bank;
    kind_e kind;
    logic [PbchNuW-1:0] nu;  // PBCH only
    al_code_t al;
    logic [CceW-1:0] cce;
    logic [AW-1:0] a;
    logic [CinitW-1:0] c_init;
    stop_cfg_t stop;
    dec_uci_t uci;
    cons_rsp_t cons;
  } dec_cmd_t;

  // A UCI result gives the winner alone: uci_pass, uci_metric and uci_bits,
  // the winner's K_r information bits in decode order (c_0 at bit 0, zero
  // above K_r); failed, metric, syndrome and bits are PDCCH fields and zero.
  // The search controller knows the kind of every entry it dispatched.
  typedef struct packed {
    logic [DecIdxW-1:0] entry;
    logic generation;
    logic [ListSize-1:0] failed;
    logic [ListSize-1:0][PmBaseW-1:0] metric;  // base plus path metric
    logic [ListSize-1:0][CrcW-1:0] syndrome;
    logic [ListSize-1:0][KMax-1:0] bits;  // CRC order, a_0 at bit 0
    logic uci_pass;  // the winner's CRC register is zero
    logic [PmBaseW-1:0] uci_metric;  // the winner's base plus path metric
    logic [UciKMax-1:0] uci_bits;
    logic [CycleW-1:0] cycles;
  } core_result_t;

  // GENERATE STREAM BEAT
  typedef struct packed {
    logic has_symbol;  // clear on a token-only or closing beat
    logic last;
    logic [1:0] bits;  // f_2i at bit 1, f_2i+1 at bit 0
    gen_job_t job;
  } sym_beat_t;

  // ABORT AND OVERRUN BROADCAST
  typedef struct packed {
    logic valid;
    status_e status;  // StAborted or StOverrun
    logic gen_en;
    logic [SlotW-1:0] gen_slot;
    logic srch_en;
    logic [SlotW-1:0] srch_slot;
  } kill_t;

  // REPORT HEADER, beat 0 of every report
  typedef struct packed {
    logic reserved;
    kind_e kind;
    logic [HitCountW-1:0] hit_count;
    rpt_flags_t flags;
    logic [EpochW-1:0] epoch;
    logic reserved_ue;
    logic [UeW-1:0] ue;
    logic [SlotW-1:0] slot;
    logic [SeqW-1:0] seq;
    logic is_search;
    status_e status;
  } rpt_header_t;

  // GENERATE REPORT, beat 1
  typedef struct packed {
    logic [13:0] reserved;
    logic [CceW-1:0] cce;
    al_code_t al;
    logic [AW-1:0] a;
    logic [RntiW-1:0] rnti;
    logic [15:0] symbols;
  } rpt_gen_t;

  // UCI GENERATE REPORT, beat 1
  typedef struct packed {
    logic [11:0] reserved;
    logic [WordAddrW-1:0] llr_word;
    logic [UciEW-1:0] e;
    logic [UciAW-1:0] a;
    logic [15:0] symbols;
  } rpt_ugen_t;

  // UCI DECODE REPORT, beats 1 and 2
  typedef struct packed {
    logic [22:0] reserved;
    logic missing1;  // a word of block 1 was not valid
    logic missing0;
    logic pass1;
    logic pass0;
    logic two_blocks;
    logic [WordAddrW-1:0] llr_word;
    logic [UciEW-1:0] e;
    logic [UciAW-1:0] a;
  } rpt_udec_t;

  typedef struct packed {
    logic [CycleW-1:0] cycles1;
    logic [PmBaseW-1:0] metric1;
    logic [CycleW-1:0] cycles0;
    logic [PmBaseW-1:0] metric0;
  } rpt_udec_blocks_t;

  // PBCH GENERATE REPORT, beat 1
  typedef struct packed {
    logic [18:0] reserved;
    logic [WordAddrW-1:0] llr_word;
    logic [PbchSsbW-1:0] ssb;
    lmax_e lmax;
    logic [PbchCellW-1:0] cell_id;
    logic [15:0] symbols;
  } rpt_bgen_t;

  // PBCH DECODE REPORT, beats 1 and 2
  typedef struct packed {
    logic [23:0] reserved;
    logic missing;  // a word of the range was not valid
    logic [PbchHypCountW-1:0] passed;  // hypotheses that passed
    logic [PbchNuW-1:0] nu;  // the winner's
    logic pass;
    logic [WordAddrW-1:0] llr_word;
    logic [PbchNuNum-1:0] mask;
    lmax_e lmax;
    logic [PbchCellW-1:0] cell_id;
  } rpt_bdec_t;

  typedef struct packed {
    logic [PbchA-1:0] payload;  // payload order, a_0 at bit 31
    logic [CycleW-1:0] cycles;
    logic [PmBaseW-1:0] metric;
  } rpt_bdec_result_t;

  // SEARCH HIT, first of four beats
  typedef struct packed {
    logic [12:0] reserved;
    logic [PmBaseW-1:0] metric;
    logic size_index;
    logic [AW-1:0] a;
    logic [CceW-1:0] cce;
    al_code_t al;
    logic [RntiW-1:0] rnti;
  } rpt_hit_t;

  // HELPERS
  function automatic logic [EW-1:0] e_of_al(input al_code_t al);
    return EW'(LlrPerCce) << al;
  endfunction

  function automatic logic [4:0] al_of_code(input al_code_t al);
    return 5'd1 << al;
  endfunction

  function automatic logic [CinitW-1:0] c_init_of(input logic [RntiW-1:0] n_rnti,
                                                    input logic [NidW-1:0] n_id);
    return {n_rnti[14:0], 6'd0, n_id};
  endfunction

  // PUCCH scrambling seed, n_RNTI 2^15 + n_ID
  function automatic logic [CinitW-1:0] uci_c_init_of(input logic [RntiW-1:0] n_rnti,
                                                        input logic [NidW-1:0] n_id);
    return {n_rnti, 5'd0, n_id};
  endfunction

  function automatic logic [StopKBinW-1:0] stop_k_bin(input logic [KW-1:0] k);
    if (k < KW'(64)) return StopKBinW'(0);
    if (k < KW'(96)) return StopKBinW'(1);
    if (k < KW'(128)) return StopKBinW'(2);
    return StopKBinW'(3);
  endfunction

  // UCI code blocks of a job of A payload bits and E coded bits
  function automatic uci_blk_t uci_blk_of(input logic [UciAW-1:0] a, input logic [UciEW-1:0] e);
    uci_blk_t blk;
    logic [UciKW-1:0] half;  // A'/2
    half = UciKW'(a >> 1) + UciKW'(a[0]);
    blk.two_blocks = a >= UciAW'(UciASegLong) || (a >= UciAW'(UciASegShort) && e >= UciEW'(UciESeg));
    blk.filler = blk.two_blocks && a[0];
    blk.long_crc = a >= UciAW'(UciAShortCrc);
    blk.k = (blk.two_blocks ? half : UciKW'(a))
        + (blk.long_crc ? UciKW'(UciCrcLongW) : UciKW'(UciCrcShortW));
    blk.e = blk.two_blocks ? e >> 1 : e;
    return blk;
  endfunction

  // Payload scrambling bits per v, by L_max
  function automatic logic [4:0] pbch_m_of(input lmax_e lmax);
    return lmax == Lmax64 ? 5'(PbchM64) : 5'(PbchM4);
  endfunction

  // Interleaved position G(j) of payload bit i, TS 38.212 7.1.1. SFN bits take
  // G(0) to G(9) in payload order, the half-frame bit G(10), the last three
  // bits G(11) to G(13) for every L_max, and the other MIB bits G(14) up.
  function automatic logic [PbchIdxW-1:0] pbch_position(input int unsigned index);
    localparam int unsigned SfnMsbW = 6;  // MIB bits 1 to 6
    localparam int unsigned Hrf = PbchMibW + PbchSfn4W;
    localparam int unsigned OtherFirst = 14;
    logic [PbchIdxW-1:0] j;
    if (index >= 1 && index <= SfnMsbW) begin
      j = PbchIdxW'(index - 1);
    end else if (index >= PbchMibW && index < Hrf) begin
      j = PbchIdxW'(index - PbchMibW + SfnMsbW);
    end else if (index == Hrf) begin
      j = PbchIdxW'(SfnMsbW + PbchSfn4W);
    end else if (index > Hrf) begin
      j = PbchIdxW'(index - Hrf + SfnMsbW + PbchSfn4W);
    end else if (index == 0) begin
      j = PbchIdxW'(OtherFirst);
    end else begin
      j = PbchIdxW'(index - SfnMsbW - 1 + OtherFirst + 1);
    end
    return PbchG[j];
  endfunction

  // Signed distance of slot a after slot b, modulo 2^16
  function automatic logic signed [SlotW-1:0] slot_diff(input logic [SlotW-1:0] a,
                                                         input logic [SlotW-1:0] b);
    return $signed(a - b);
  endfunction

endpackage

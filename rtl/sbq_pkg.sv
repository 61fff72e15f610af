// =============================================================================
// sbq_pkg.sv : build configuration, constants and shared types
// =============================================================================

package sbq_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned D_MAX;
    int unsigned NUM_ENGINES;
    // derived sizes
    int unsigned S_MAX;
    int unsigned HALF;
    int unsigned VPL;
    int unsigned LAYERS_MAX;
    int unsigned RING_SLOTS;
    int unsigned DQ_BITS;
    int unsigned WIN_ENTRIES;
    int unsigned REL_ENTRIES;
    int unsigned R_MAX;
    int unsigned REL_GAP;
    // derived widths
    int unsigned ROW_W;
    int unsigned COL_W;
    int unsigned PLAQ_W;
    int unsigned LAYER_W;
    int unsigned VTX_W;
    int unsigned SLOT_W;
    int unsigned ENG_W;
    int unsigned WIN_W;
    int unsigned REL_W;
    int unsigned DEFECT_W;
    int unsigned BEAT_W;
    // flag storage
    int unsigned FLAG_WORDS;
    int unsigned FLAG_STORE;
    int unsigned FLAG_ADDR_W;
    int unsigned FLAG_RING_W;
  } sbq_cfg_t;

  function automatic int unsigned sbq_clog2(int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned sbq_ceil64(int unsigned bits);
    return (bits + 63) / 64;
  endfunction

  // Flag words of one layer at a distance: d^2 data flags and the S
  // measurement flags of one basis, packed from bit 0.
  function automatic int unsigned sbq_flag_words(int unsigned d);
    return sbq_ceil64(d * d + (d * d - 1) / 2);
  endfunction

  // Longest commit record at a distance: header, timestamp, two B or F
  // sections and two A sections with both crossing masks.
  function automatic int unsigned sbq_record_beats(int unsigned d);
    int unsigned dq_beats;
    int unsigned s_beats;
    dq_beats = sbq_ceil64(d * d);
    s_beats  = sbq_ceil64((d * d - 1) / 2);
    return 2 + 2 * (1 + dq_beats) + 2 * (1 + dq_beats + 2 * s_beats);
  endfunction

  // Frame cycles of a four-section record at a distance: d + 5 per B or F
  // section and 3d + 9 per A section, a slot read, a load and a done cycle
  // included.
  function automatic int unsigned sbq_frame_epoch(int unsigned d);
    return 8 * d + 28;
  endfunction

  function automatic sbq_cfg_t sbq_cfg(int unsigned d_max, int unsigned num_engines);
    sbq_cfg_t cfg;
    cfg.D_MAX       = d_max;
    cfg.NUM_ENGINES = num_engines;
    cfg.S_MAX       = (d_max * d_max - 1) / 2;
    cfg.HALF        = (d_max + 1) / 2;
    cfg.VPL         = ((d_max + 1) * (d_max + 1) + 1) / 2;
    cfg.LAYERS_MAX  = 3 * d_max;
    cfg.RING_SLOTS  = 7 * d_max;
    cfg.DQ_BITS     = d_max * d_max;
    cfg.WIN_ENTRIES = 16;
    cfg.REL_ENTRIES = 8;
    cfg.R_MAX       = sbq_record_beats(d_max);
    cfg.REL_GAP     = (sbq_frame_epoch(d_max) > cfg.R_MAX) ? sbq_frame_epoch(d_max) : cfg.R_MAX;
    cfg.ROW_W       = sbq_clog2(d_max + 1);
    cfg.COL_W       = sbq_clog2(cfg.HALF);
    cfg.PLAQ_W      = sbq_clog2(cfg.VPL);
    cfg.LAYER_W     = sbq_clog2(cfg.LAYERS_MAX + 2);
    cfg.VTX_W       = sbq_clog2((cfg.LAYERS_MAX + 1) * cfg.VPL);
    cfg.SLOT_W      = sbq_clog2(cfg.RING_SLOTS);
    cfg.ENG_W       = sbq_clog2(num_engines);
    cfg.WIN_W       = sbq_clog2(cfg.WIN_ENTRIES);
    cfg.REL_W       = sbq_clog2(cfg.REL_ENTRIES);
    cfg.DEFECT_W    = sbq_clog2(cfg.LAYERS_MAX * cfg.S_MAX + 1);
    cfg.BEAT_W      = sbq_clog2(cfg.R_MAX + 1);
    cfg.FLAG_WORDS  = sbq_flag_words(d_max);
    cfg.FLAG_STORE  = cfg.LAYERS_MAX * cfg.FLAG_WORDS;
    cfg.FLAG_ADDR_W = sbq_clog2(cfg.FLAG_STORE);
    cfg.FLAG_RING_W = sbq_clog2(cfg.RING_SLOTS * cfg.FLAG_WORDS);
    return cfg;
  endfunction

  localparam sbq_cfg_t SbqCfgDefault = sbq_cfg(11, 4);

  // ===========================================================================
  // Field widths fixed by the interface
  // ===========================================================================

  localparam int unsigned DataW = 64;
  localparam int unsigned RoundW = 15;
  localparam int unsigned StampW = 48;
  localparam int unsigned CycleW = 32;
  localparam int unsigned DistW = 5;
  localparam int unsigned WeightW = 4;
  localparam int unsigned LatencyW = 20;
  localparam int unsigned BudgetW = 16;
  localparam int unsigned StepW = 16;
  localparam int unsigned CheckW = 32;
  localparam int unsigned EpochW = 16;
  localparam int unsigned TagW = 5;
  localparam int unsigned MaxEngines = 8;
  localparam int unsigned ErrBufW = 3;

  localparam logic [RoundW-1:0] RoundLast = '1;

  // ===========================================================================
  // Timing constants
  // ===========================================================================

  localparam int unsigned Tail = 240;
  localparam int unsigned SpacingLead = 2;

  // Release spacing is compared modulo 2^SpacingW. Every release still to
  // start lies within L of the cycle counter, so the short compare finds every
  // true overlap and only adds a hold for a record held back that long.
  localparam int unsigned SpacingW = LatencyW + 2;
  localparam int unsigned DispatchSlack = 64;
  localparam int unsigned ScrubDivisor = 31;
  localparam int unsigned AbortCycles = 16;
  localparam int unsigned ResetFence = 4;
  localparam int unsigned BudgetMin = 128;

  // ===========================================================================
  // Weight table
  // ===========================================================================

  // Cleared, every circuit-level round 0 is an invalid configuration.
  localparam bit CircuitDecode = 1'b1;

  localparam int unsigned WtFields = 9;
  localparam int unsigned WtWordW = WtFields * WeightW;
  localparam int unsigned WtSlotW = 8;
  localparam int unsigned WtCountW = 4;
  localparam int unsigned WtUnusedField = 2;

  // ===========================================================================
  // Erasure and leakage flags
  // ===========================================================================

  // Cleared, every round 0 with FLAGS set is an invalid configuration.
  localparam bit FlagsDecode = 1'b0;

  // ===========================================================================
  // Engine step costs, in cycles
  // ===========================================================================

  localparam int unsigned CostStart = 32;
  localparam int unsigned CostLoad = 2;
  localparam int unsigned CostGrowPass = 24;
  localparam int unsigned CostFusePass = 16;
  localparam int unsigned CostStop = 12;
  localparam int unsigned CostVisit = 2;
  localparam int unsigned CostFuse = 2;
  localparam int unsigned CostLink = 2;
  localparam int unsigned CostTree = 4;
  localparam int unsigned CostFinish = 48;
  localparam int unsigned CostSlab = 1;
  localparam int unsigned CostFlag = 1;
  localparam int unsigned CostErasePass = 24;
  localparam int unsigned CostErase = 2;

  // most edges that one visit completes, per graph mode
  localparam int unsigned VisitFanoutPhen = 6;
  localparam int unsigned VisitFanoutCircuit = 12;

  // Largest root height under union by size, floor(log2(LAYERS_MAX * S_MAX)),
  // because a tree of height h holds 2^h real vertices or more.
  function automatic int unsigned sbq_link_max(int unsigned d_max);
    int unsigned vertices;
    int unsigned height;
    vertices = 3 * d_max * ((d_max * d_max - 1) / 2);
    height   = 0;
    while ((2 << height) <= vertices) height++;
    return height;
  endfunction

  // Width of a root height, 0 to LinkMax + 1.
  function automatic int unsigned sbq_height_w(int unsigned d_max);
    return sbq_clog2(sbq_link_max(d_max) + 2);
  endfunction

  // Width of the engine's step accumulator: the budget field, or the work of
  // a full load (load_max vertices), one pass at its worst and the finish
  // where that is wider.
  function automatic int unsigned sbq_acc_w(int unsigned d_max, int unsigned load_max);
    int unsigned load_work;
    load_work = CostStart + CostLoad * load_max + CostGrowPass + CostVisit +
        CostLink * sbq_link_max(d_max) + CostStop + CostFinish;
    return sbq_clog2((load_work >= (1 << BudgetW)) ? load_work + 1 : (1 << BudgetW));
  endfunction

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  typedef enum logic {
    BasisX = 1'b0,
    BasisZ = 1'b1
  } basis_e;

  typedef enum logic {
    GraphPhen    = 1'b0,
    GraphCircuit = 1'b1
  } graph_e;

  typedef enum logic [1:0] {
    WinA    = 2'd0,
    WinB    = 2'd1,
    WinF    = 2'd2,
    WinNone = 2'd3
  } win_kind_e;

  // Incident edge directions as the four-bit codes of the circuit-level
  // graph, in both modes. Bit 3 marks an owned direction, and the opposite
  // of code c is c ^ 8.
  typedef enum logic [3:0] {
    DirNone = 4'd0,
    DirUl   = 4'd1,
    DirUr   = 4'd2,
    DirTu   = 4'd4,
    DirAu   = 4'd5,
    DirBu   = 4'd6,
    DirHu   = 4'd7,
    DirDr   = 4'd9,
    DirDl   = 4'd10,
    DirTd   = 4'd12,
    DirAd   = 4'd13,
    DirBd   = 4'd14,
    DirHd   = 4'd15
  } dir_e;

  localparam int unsigned PhenDirs = 6;
  localparam int unsigned CircuitDirs = 12;

  // growth order of each mode, lane 0 first
  localparam dir_e PhenLaneDir[PhenDirs] = '{DirUl, DirUr, DirTd, DirTu, DirDl, DirDr};
  localparam dir_e CircuitLaneDir[CircuitDirs] = '{
      DirUl,
      DirUr,
      DirTu,
      DirAu,
      DirBu,
      DirHu,
      DirDr,
      DirDl,
      DirTd,
      DirAd,
      DirBd,
      DirHd
  };

  function automatic dir_e dir_opposite(dir_e dir);
    return dir_e'(dir ^ 4'd8);
  endfunction

  // edge slots owned by a vertex position
  typedef enum logic [1:0] {
    SlotDl = 2'd0,
    SlotDr = 2'd1,
    SlotTd = 2'd2
  } edge_slot_e;

  // round-closed event kinds
  typedef enum logic [1:0] {
    EvtRound   = 2'd0,
    EvtClosing = 2'd1,
    EvtAbort   = 2'd2
  } evt_kind_e;

  // ===========================================================================
  // Window section flags
  // ===========================================================================

  typedef struct packed {
    logic aborted;
    logic mismatch;
    logic voted;
    logic duplicated;
    logic not_decoded;
    logic overflow;
  } win_flags_t;

  // ===========================================================================
  // Per-experiment configuration, latched at round 0
  // ===========================================================================

  // Fields added for later features lead the struct, which keeps the bit
  // positions of the others.
  typedef struct packed {
    logic                flags;
    graph_e              graph;
    logic                weight_bank;
    logic [DistW-1:0]    d;
    logic [DistW-1:0]    c;
    logic [DistW-1:0]    u;
    logic [WeightW-1:0]  w_space;
    logic [WeightW-1:0]  w_time;
    logic [LatencyW-1:0] latency;
    logic [BudgetW-1:0]  budget;
    basis_e              init_basis;
    basis_e              readout_basis;
  } xcfg_t;

  // ===========================================================================
  // Ingest status pulses toward the registers
  // ===========================================================================

  typedef struct packed {
    logic drop;
    logic reject;
    logic abort_gap;
    logic abort_dup;
    logic abort_length;
    logic abort_restart;
    logic start;
    logic closing;
  } ingest_evt_t;

  // ===========================================================================
  // Commit record layout at a run-time distance
  // ===========================================================================

  // beats of a data-qubit mask, ceil(d^2 / 64)
  function automatic logic [7:0] record_mask_beats(logic [DistW-1:0] d);
    unique case (d)
      5'd3, 5'd5, 5'd7: return 8'd1;
      5'd9, 5'd11:      return 8'd2;
      5'd13:            return 8'd3;
      5'd15:            return 8'd4;
      default:          return 8'd5;
    endcase
  endfunction

  // beats of a crossing mask, ceil(S / 64)
  function automatic logic [7:0] record_cross_beats(logic [DistW-1:0] d);
    unique case (d)
      5'd3, 5'd5, 5'd7, 5'd9, 5'd11: return 8'd1;
      5'd13, 5'd15:                  return 8'd2;
      default:                       return 8'd3;
    endcase
  endfunction

  // ===========================================================================
  // Register file event positions
  // ===========================================================================

  localparam int unsigned StatusW = 9;
  localparam int unsigned NumCounters = 9;
  localparam int unsigned LiveW = 3;
  localparam int unsigned LastErrW = 17;

  typedef enum int unsigned {
    StatusAbort,
    StatusDrop,
    StatusReject,
    StatusOverflow,
    StatusNotDecoded,
    StatusMismatch,
    StatusRetired,
    StatusLate,
    StatusBackstop
  } status_bit_e;

  typedef enum int unsigned {
    CountWindows,
    CountDuplicated,
    CountVoted,
    CountOverflow,
    CountNotDecoded,
    CountMismatch,
    CountLate,
    CountAbort,
    CountDrop
  } counter_e;

endpackage

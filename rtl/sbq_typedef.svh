// =============================================================================
// sbq_typedef.svh : request and response structs sized by the build
// =============================================================================

`ifndef SBQ_TYPEDEF_SVH
`define SBQ_TYPEDEF_SVH

// Declares the plaquette and vertex structs of the build.
`define SBQ_TYPEDEF_VTX(CFG)                                                   \
  typedef struct packed {                                                      \
    logic [(CFG).ROW_W-1:0] i;                                                 \
    logic [(CFG).COL_W-1:0] jh;                                                \
  } plaq_t;                                                                    \
                                                                               \
  typedef struct packed {                                                      \
    logic [(CFG).LAYER_W-1:0] layer;                                           \
    plaq_t                    plaq;                                            \
  } vtx_t;

// Declares every struct passed between units for one build configuration.
// The top level and the unit testbench wrappers expand it once and hand the
// types down as type parameters.
`define SBQ_TYPEDEF_ALL(CFG)                                                   \
  `SBQ_TYPEDEF_VTX(CFG)                                                        \
                                                                               \
  typedef struct packed {                                                      \
    logic                      close;                                          \
    sbq_pkg::basis_e           basis;                                          \
    plaq_t                     plaq;                                           \
    logic [1:0]                covers_x;                                       \
    logic [1:0]                covers_z;                                       \
  } rb_wr_t;                                                                   \
                                                                               \
  typedef struct packed {                                                      \
    sbq_pkg::basis_e           basis;                                          \
    logic [(CFG).SLOT_W-1:0]   first;                                          \
    logic [(CFG).LAYER_W-1:0]  count;                                          \
  } rb_range_t;                                                                \
                                                                               \
  typedef struct packed {                                                      \
    sbq_pkg::basis_e           basis;                                          \
    logic [(CFG).SLOT_W-1:0]   first;                                          \
    logic [(CFG).LAYER_W-1:0]  count;                                          \
  } rb_rd_req_t;                                                               \
                                                                               \
  typedef struct packed {                                                      \
    logic                      last;                                           \
    logic [(CFG).LAYER_W-1:0]  layer;                                          \
    plaq_t                     plaq;                                           \
  } defect_t;                                                                  \
                                                                               \
  typedef struct packed {                                                      \
    sbq_pkg::evt_kind_e                 kind;                                  \
    logic                               first;                                 \
    logic [sbq_pkg::RoundW-1:0]         round;                                 \
    logic [(CFG).SLOT_W-1:0]            slot;                                  \
    logic [sbq_pkg::CycleW-1:0]         cycle;                                 \
    logic [sbq_pkg::StampW-1:0]         stamp;                                 \
    logic [(CFG).PLAQ_W:0]              count_x;                               \
    logic [(CFG).PLAQ_W:0]              count_z;                               \
    sbq_pkg::xcfg_t                     xcfg;                                  \
  } round_evt_t;                                                               \
                                                                               \
  typedef struct packed {                                                      \
    sbq_pkg::graph_e                    graph;                                 \
    logic [(CFG).WIN_W-1:0]             win;                                   \
    sbq_pkg::basis_e                    basis;                                 \
    sbq_pkg::win_kind_e                 kind;                                  \
    logic [sbq_pkg::DistW-1:0]          d;                                     \
    logic [sbq_pkg::WeightW-1:0]        w_space;                               \
    logic [sbq_pkg::WeightW-1:0]        w_time;                                \
    logic [(CFG).LAYER_W-1:0]           layers;                                \
    logic                               lower_open;                            \
    logic                               upper_open;                            \
    logic [(CFG).LAYER_W-1:0]           space_lo;                              \
    logic [(CFG).LAYER_W-1:0]           space_hi;                              \
    logic [(CFG).LAYER_W-1:0]           time_lo;                               \
    logic [(CFG).LAYER_W-1:0]           time_hi;                               \
    logic                               cross_lo_en;                           \
    logic [(CFG).LAYER_W-1:0]           cross_lo_layer;                        \
    logic                               cross_hi_en;                           \
    logic [(CFG).LAYER_W-1:0]           cross_hi_layer;                        \
    logic [(CFG).VPL-1:0]               art_lo;                                \
    logic [(CFG).VPL-1:0]               art_hi;                                \
    logic [sbq_pkg::BudgetW-1:0]        limit;                                 \
  } dispatch_t;                                                                \
                                                                               \
  typedef struct packed {                                                      \
    plaq_t                              plaq;                                  \
    logic [sbq_pkg::WtWordW-1:0]        word;                                  \
  } slab_t;                                                                    \
                                                                               \
  typedef struct packed {                                                      \
    logic [(CFG).WIN_W-1:0]             win;                                   \
    logic                               overflow;                              \
    logic                               backstop;                              \
    logic                               aborted;                               \
    logic [sbq_pkg::StepW-1:0]          steps;                                 \
    logic [sbq_pkg::CheckW-1:0]         grow_sig;                              \
    logic [sbq_pkg::CheckW-1:0]         fuse_check;                            \
    logic [sbq_pkg::CheckW-1:0]         peel_sig;                              \
    logic [(CFG).DQ_BITS-1:0]           data_mask;                             \
    logic [(CFG).VPL-1:0]               cross_lo;                              \
    logic [(CFG).VPL-1:0]               cross_hi;                              \
  } result_t;                                                                  \
                                                                               \
  typedef struct packed {                                                      \
    logic [(CFG).LAYER_W-1:0]           layer;                                 \
    plaq_t                              plaq;                                  \
    logic [2:0]                         slot;                                  \
    logic                               committed;                             \
  } correction_t;                                                              \
                                                                               \
  typedef struct packed {                                                      \
    logic [(CFG).WIN_W-1:0]             win;                                   \
    sbq_pkg::basis_e                    basis;                                 \
    sbq_pkg::win_kind_e                 kind;                                  \
    logic [(CFG).REL_W-1:0]             rel;                                   \
    logic [1:0]                         section;                               \
    logic [sbq_pkg::RoundW-1:0]         first_round;                           \
    logic [sbq_pkg::RoundW-1:0]         last_round;                            \
    logic [sbq_pkg::DistW-1:0]          d;                                     \
    logic [sbq_pkg::BudgetW-1:0]        limit;                                 \
    logic [sbq_pkg::CycleW-1:0]         deadline;                              \
    sbq_pkg::win_flags_t                carry;                                 \
    logic                               lo_target_en;                          \
    logic [(CFG).WIN_W-1:0]             lo_target;                             \
    logic                               hi_target_en;                          \
    logic [(CFG).WIN_W-1:0]             hi_target;                             \
    logic [(CFG).NUM_ENGINES-1:0]       copies;                                \
    logic [(CFG).ENG_W-1:0]             primary;                               \
  } win_info_t;                                                                \
                                                                               \
  typedef struct packed {                                                      \
    win_info_t                          info;                                  \
    sbq_pkg::win_flags_t                flags;                                 \
    logic [(CFG).DQ_BITS-1:0]           data_mask;                             \
    logic [(CFG).VPL-1:0]               cross_lo;                              \
    logic [(CFG).VPL-1:0]               cross_hi;                              \
  } final_t;                                                                   \
                                                                               \
  typedef struct packed {                                                      \
    sbq_pkg::graph_e                    graph;                                 \
    logic                               weight_bank;                           \
    logic [(CFG).REL_W-1:0]             rel;                                   \
    logic [sbq_pkg::CycleW-1:0]         release_cycle;                         \
    logic [sbq_pkg::StampW-1:0]         stamp;                                 \
    logic [sbq_pkg::RoundW-1:0]         round;                                 \
    logic                               final_epoch;                           \
    logic                               aborted;                               \
    logic [sbq_pkg::DistW-1:0]          d;                                     \
    logic [sbq_pkg::EpochW-1:0]         epoch;                                 \
    logic [2:0]                         sections;                              \
  } epoch_t;                                                                   \
                                                                               \
  typedef struct packed {                                                      \
    logic                               write;                                 \
    logic                               held;                                  \
    logic                               strobe_full;                           \
    sbq_pkg::basis_e                    basis;                                 \
    logic                               bank;                                  \
    logic [sbq_pkg::WtSlotW-1:0]        slot;                                  \
    logic                               half;                                  \
    logic [31:0]                        data;                                  \
  } wt_req_t;                                                                  \
                                                                               \
  typedef struct packed {                                                      \
    logic                               bank;                                  \
    logic [(CFG).PLAQ_W-1:0]            slot;                                  \
  } wt_disp_t;

// Declares the edge struct passed between the engine's growth, fusion and
// peeling units, over the vertex struct of SBQ_TYPEDEF_VTX. The engine and the
// unit synthesis tops expand it.
`define SBQ_TYPEDEF_ENGINE(CFG)                                                \
  typedef struct packed {                                                      \
    vtx_t          x;                                                          \
    sbq_pkg::dir_e dir;                                                        \
    vtx_t          far;                                                        \
    logic          far_boundary;                                               \
  } fuse_edge_t;

`endif

// Payload sizes and structs of the top level, derived from CFG in the including module.

// Names from pmd_pkg are written out in full, because an including module may declare its own
// constant of the same name (COUNT_W in some formal harnesses). There is no include guard: every
// module that includes the file needs its own copy of the declarations.

// SIZES
localparam int unsigned BINS = CFG.BINS;
localparam int unsigned MATERIALS = CFG.MATERIALS;
localparam int unsigned LANES = CFG.LANES;
localparam int unsigned GROUPS = CFG.GROUPS;
localparam int unsigned SEQ_W = pmd_pkg::seq_width(CFG);
localparam int unsigned PIX_W = pmd_pkg::pixel_width(CFG);
localparam int unsigned GROUP_W = pmd_pkg::group_width(CFG);
localparam int unsigned LANE_W = pmd_pkg::clog2_min1(LANES);
localparam int unsigned BANK_ADDR_W = pmd_pkg::bank_addr_width(CFG);
localparam int unsigned TABLE_ADDR_W = pmd_pkg::table_addr_width(CFG);
localparam int unsigned TABLE_DATA_W = pmd_pkg::table_data_width(CFG);
localparam int unsigned ROW_PIXELS_W = pmd_pkg::column_width(CFG) + 1;

// PAYLOADS
typedef struct packed {
  logic [SEQ_W-1:0]           seq;
  logic [PIX_W-1:0]           index;
  logic                       row_end;
  logic                       view_first;
  logic                       view_last;
  logic                       epoch;
  logic                       wide;  // ROW_PIXELS of the view above ROW_MAX
  logic                       bad;  // set by the neighbour unit
  logic [pmd_pkg::FLAG_W-1:0] flags;
} tag_t;

// row_pixels is ROW_PIXELS of the view in its low bits, and is used only by views that are not
// wide.
typedef struct packed {
  tag_t                                  tag;
  logic [pmd_pkg::FLUX_W-1:0]            flux;
  logic [ROW_PIXELS_W-1:0]               row_pixels;
  logic                                  air_reference;  // drift reference column
  logic                                  drift_clear;  // first pixel of a view that clears
  logic [BINS-1:0][pmd_pkg::COUNT_W-1:0] count;
} raw_pixel_t;

typedef struct packed {
  tag_t                                 tag;
  logic [pmd_pkg::FLUX_W-1:0]           flux;
  logic [ROW_PIXELS_W-1:0]              row_pixels;
  logic                                 air_reference;
  logic                                 drift_clear;
  logic [BINS-1:0]                      starved;
  logic [BINS-1:0][pmd_pkg::CORR_W-1:0] count;
} corr_pixel_t;

// The widths hold the sums over a 2x2 block, and members is 1 for a single pixel.
typedef struct packed {
  tag_t                                        tag;
  logic [pmd_pkg::FLUX_W-1:0]                  flux;
  logic [ROW_PIXELS_W-1:0]                     row_pixels;
  logic                                        air_reference;  // of the block after pmd_binning
  logic                                        drift_clear;
  logic                                        binned;  // a block of a view with binning
  logic                                        correct;  // apply the charge-sharing products
  logic [pmd_pkg::MEMBER_W-1:0]                members;
  logic [BINS-1:0]                             starved;
  logic [BINS-1:0][pmd_pkg::WINDOW_COUNT_W-1:0] count;
  logic [BINS-1:0][pmd_pkg::DIFF_W-1:0]        edge_diff;
  logic [BINS-1:0][pmd_pkg::DIFF_W-1:0]        corner_diff;
} window_pixel_t;

typedef struct packed {
  tag_t                              tag;
  logic [BINS-1:0][pmd_pkg::X_W-1:0] x;
} line_pixel_t;

typedef struct packed {
  tag_t                              tag;
  logic [GROUP_W-1:0]                group;
  logic [pmd_pkg::DEGREE_W-1:0]      degree;
  logic [BINS-1:0][pmd_pkg::X_W-1:0] x;
} lane_operand_t;

typedef struct packed {
  tag_t                                     tag;
  logic [MATERIALS-1:0][pmd_pkg::ACC_W-1:0] acc;
} result_t;

typedef struct packed {
  logic [pmd_pkg::VIEW_W-1:0]    view;
  logic [15:0]                   received;
  logic [pmd_pkg::SUMMARY_W-1:0] summary;
} view_record_t;

typedef struct packed {
  pmd_pkg::pmd_table_e     table_id;
  logic                    copy;
  logic [TABLE_ADDR_W-1:0] addr;
  logic [TABLE_DATA_W-1:0] data;
} table_write_t;

typedef struct packed {
  logic                   valid;
  logic [BANK_ADDR_W-1:0] addr;
} coef_request_t;

typedef logic [pmd_pkg::COEF_W-1:0] coef_response_t;

// per-bin charge-sharing gains of one epoch
typedef struct packed {
  logic [BINS-1:0][pmd_pkg::GAIN_W-1:0] edge_gain;
  logic [BINS-1:0][pmd_pkg::GAIN_W-1:0] corner_gain;
} gain_set_t;

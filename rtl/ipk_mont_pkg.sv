// =============================================================================
// ipk_mont_pkg.sv : Montgomery array internal types and constants
// =============================================================================

package ipk_mont_pkg;

  import ipk_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CELL_W = 7;
  localparam int unsigned SPACING_W = 7;
  localparam int unsigned STAMP_W = 7;
  localparam int unsigned TIME_W = 14;
  localparam int unsigned SEG_W = 2;

  // ---------------------------------------------------------------------------
  // Row schedule per operation
  // ---------------------------------------------------------------------------
  // Pre-cells run ahead of cell 0 of every operation in a row. The MM pre-cell
  // forms the quotient of row 0 and the product a_(i+1)·b_0 for the quotient
  // of the next row. SPACING_* is the shortest distance in slots between the
  // starts of two consecutive rows.
  localparam int unsigned PRE_MM = 1;
  localparam int unsigned PRE_MMX = 6;
  localparam int unsigned PRE_MUL = 0;
  localparam int unsigned SPACING_MM = 2;
  localparam int unsigned SPACING_MMX = 8;
  localparam int unsigned SPACING_MUL = 2;
  localparam int unsigned MMX_Q_PRE = 3;
  localparam int unsigned EXTRA_CELLS = 4;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [SPACING_W-1:0] spacing_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [TIME_W-1:0] rtime_t;

  // ---------------------------------------------------------------------------
  // Item passed from PE to PE, one per slot of a row
  // ---------------------------------------------------------------------------
  typedef struct packed {
    mont_op_e         op;
    logic [SEG_W-1:0] seg;
    logic             lead;
    logic             pre;
    cell_t            idx;
    cell_t            row;
    cell_t            last_row;
    cell_t            cells_m1;
    spacing_t         gap;
  } mont_ctrl_t;

  // ---------------------------------------------------------------------------
  // Row 0 item of a chained train, taken from the partial result queue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic take;
    logic a_link;
    logic b_head;
    logic b_prev;
    logic next;
    logic pop;
  } mont_chain_t;

  // ---------------------------------------------------------------------------
  // Train handed from the scheduler to the result writer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    mont_op_e                           op;
    logic [1:0]                         count_m1;
    wcount_t                            words;
    wcount_t                            rows;
    logic [TRAIN_MAX-1:0][OPMEM_AW-1:0] d_base;
  } mont_train_t;

endpackage

// ============================================================================
// pen_peel_pkg.sv : types of the binary structure phase
// ============================================================================

package pen_peel_pkg;

  import pen_pkg::*;

  // Check state word: unresolved erased count and XOR of their indices
  typedef struct packed {
    logic [CNT_W-1:0] count;
    logic [IDX_W-1:0] sum;
  } chk_state_t;

  typedef enum logic [1:0] {
    CHK_OP_INC  = 2'd0,
    CHK_OP_DEC  = 2'd1,
    CHK_OP_SCAN = 2'd2
  } chk_op_e;

  // One edge applied to a check during build or peeling
  typedef struct packed {
    chk_op_e          op;
    logic [IDX_W-1:0] chk_index;
    logic [IDX_W-1:0] var_index;
  } chk_edge_t;

  // Owner of an outstanding column lookup
  typedef struct packed {
    logic [IDX_W-1:0] var_index;
    logic [IDX_W-1:0] skip_chk;
    logic             peel;
  } lk_tag_t;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_INTAKE = 3'd1,
    ST_SCAN   = 3'd2,
    ST_PEEL   = 3'd3,
    ST_DRAIN  = 3'd4
  } peel_state_e;

endpackage

// ============================================================================
// pen_peel_pkg.sv : types of the binary structure phase
// ============================================================================

package pen_peel_pkg;

  import pen_pkg::*;

  // Check state banks, by the low bits of the check index
  localparam int unsigned CHK_BANKS = 2;
  localparam int unsigned CHK_BANK_W = $clog2(CHK_BANKS);

  // Check state word: unresolved erased count and XOR of their indices. A
  // resolving check is never decremented for its own variable, so it keeps a
  // count of one and the XOR of that variable for the rest of the phase.
  typedef struct packed {
    logic [CNT_W-1:0] count;
    logic [IDX_W-1:0] sum;
    logic             touched;  // the check has an erased variable
  } chk_state_t;

  typedef enum logic [2:0] {
    CHK_OP_INC  = 3'd0,
    CHK_OP_DEC  = 3'd1,
    CHK_OP_SCAN = 3'd2,
    CHK_OP_READ = 3'd3,
    CHK_OP_LIST = 3'd4   // read of the residual list, any count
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
    logic             resolve;    // clear for the list of an inactivated variable
  } lk_tag_t;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_INTAKE = 4'd1,
    ST_SCAN   = 4'd2,
    ST_PEEL   = 4'd3,
    ST_DRAIN  = 4'd4,
    ST_CURSOR = 4'd5,
    ST_INACT  = 4'd6,
    ST_ELIM   = 4'd7,
    ST_RESID  = 4'd8,
    ST_LOCATE = 4'd9,
    ST_RESUME = 4'd10
  } peel_state_e;

  // Step of the elimination walks
  typedef enum logic [2:0] {
    EL_IDLE  = 3'd0,
    EL_VEC   = 3'd1,
    EL_LEFT  = 3'd2,
    EL_SWEEP = 3'd3,
    EL_FINAL = 3'd4,
    EL_CUT   = 3'd5,
    EL_WAIT  = 3'd6
  } elim_step_e;

  // Work item of the variable-state stage of the walks
  typedef enum logic [2:0] {
    VOP_TERM  = 3'd0,
    VOP_STORE = 3'd1,
    VOP_ROW   = 3'd2,
    VOP_TEST  = 3'd3,
    VOP_FINAL = 3'd4,
    VOP_CUT   = 3'd5
  } var_op_e;

  typedef struct packed {
    var_op_e          op;
    logic [IDX_W-1:0] index;       // variable, or the check of VOP_ROW
    logic             determined;  // VOP_FINAL
    logic             pivot;       // VOP_FINAL
  } var_item_t;

  // ==========================================================================
  // Residual checks and location
  // ==========================================================================

  // Step of the residual check steps of a CHECK phase
  typedef enum logic [1:0] {
    RS_IDLE   = 2'd0,
    RS_WALK   = 2'd1,
    RS_SETTLE = 2'd2,
    RS_LIST   = 2'd3
  } resid_step_e;

  // Step of the location phase
  typedef enum logic [3:0] {
    LS_IDLE      = 4'd0,
    LS_RESID     = 4'd1,
    LS_LABEL_REC = 4'd2,
    LS_LABEL_COL = 4'd3,
    LS_LSEND     = 4'd4,
    LS_SOURCE    = 4'd5,
    LS_WALK      = 4'd6,
    LS_COMPARE   = 4'd7,
    LS_SET       = 4'd8,
    LS_DRAIN     = 4'd9
  } loc_step_e;

  // Operation on the check label RAM
  typedef enum logic {
    LR_READ   = 1'b0,
    LR_UPDATE = 1'b1   // label ^= value
  } lram_kind_e;

  typedef struct packed {
    lram_kind_e         kind;
    logic [IDX_W-1:0]   index;
    logic [LABEL_W-1:0] value;
  } lram_op_t;

  // ==========================================================================
  // RESUME from an ELIM image
  // ==========================================================================

  typedef enum logic [2:0] {
    RM_IDLE   = 3'd0,
    RM_COLS   = 3'd1,  // inactive columns to pen_dense
    RM_ARRIVE = 3'd2,  // arrival intake
    RM_SETTLE = 3'd3,  // arrival rows reduced, rank final
    RM_SOURCE = 3'd4,  // source index of every arrival list entry
    RM_SWEEP  = 3'd5   // determinacy tests of the open variables
  } rsm_step_e;

  // Variable state word on its way from the RAM
  typedef struct packed {
    logic [IDX_W-1:0] index;
    vstate_t          word;
    logic             failed;     // failed its CRC in an earlier attempt
    logic             ecc_error;
  } rsm_word_t;

  // Open variable waiting for its test result
  typedef struct packed {
    logic [IDX_W-1:0] index;
    vstate_t          word;
  } rsm_test_t;

endpackage

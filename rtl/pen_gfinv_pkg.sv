// ============================================================================
// pen_gfinv_pkg.sv : GF(2^8) arithmetic and RS inversion types
// ============================================================================

package pen_gfinv_pkg;

  import pen_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned ROW_W       = $clog2(RS_R_MAX);
  localparam int unsigned MAT_COLS    = 2 * RS_R_MAX;  // erased columns, then the transform
  localparam int unsigned XCOL0       = RS_R_MAX;      // first transform column
  localparam int unsigned MAT_COL_W   = $clog2(MAT_COLS);
  localparam int unsigned M_WORDS     = 2048;
  localparam int unsigned M_ADDR_W    = $clog2(M_WORDS);
  localparam int unsigned M_GROUPS    = RS_R_MAX / LANES;
  localparam int unsigned ERA_CNT_W   = RS_COL_W + 1;  // erased count, up to 255
  localparam int unsigned VAR_CREDITS = 4;
  localparam int unsigned TAB_CREDITS = 8;
  localparam int unsigned SYN_Q_W     = $clog2(RS_R_MAX);  // residual check index
  localparam logic [GF_W-1:0] GF_POLY = 8'h1D;     // x^8 + x^4 + x^3 + x^2 + 1
  // verilog_format: on

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [3:0] {
    GI_IDLE   = 4'd0,
    GI_WALK   = 4'd1,  // variable state reads
    GI_LOAD   = 4'd2,  // table entries of the erased columns
    GI_PREP   = 4'd3,  // pivot row read, inverse and scaling
    GI_SWEEP  = 4'd4,  // row updates against the pivot row
    GI_RANK   = 4'd5,  // unused rows numbered as residual checks
    GI_BUILD  = 4'd6,  // recovery matrix columns
    GI_DRAIN  = 4'd7,  // error or abort, waiting for reads in flight
    GI_LOCATE = 4'd8   // location phase
  } gfinv_state_e;

  typedef logic [MAT_COLS-1:0][GF_W-1:0] mat_row_t;
  typedef logic [RS_R_MAX-1:0][GF_W-1:0] tgt_vec_t;

  // Table read in flight
  typedef struct packed {
    logic [ROW_W-1:0]    row;
    logic [RS_COL_W-1:0] column;  // target in the load, segment in the build
    logic                high;    // odd segment, byte 1 of the word
    logic                build;
  } tab_tag_t;

  // Location
  typedef enum logic [2:0] {
    LC_IDLE  = 3'd0,
    LC_SETUP = 3'd1,  // lowest non-zero syndrome byte
    LC_PICK  = 3'd2,  // its value and the word that holds h'(a, j)
    LC_SCAN  = 3'd3,  // one RAM word a cycle
    LC_DRAIN = 3'd4,  // reads and compares in flight
    LC_MARK  = 3'd5   // located segment to the failed-segment store
  } locate_state_e;

  // Word of a received column on its way through the pipeline
  typedef struct packed {
    logic [RS_COL_W-1:0] seg;
    logic [RS_GRP_W-1:0] group;
    logic                first;  // the word that holds h'(a, j)
    logic                last;
  } locate_tag_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  function automatic logic [GF_W-1:0] gf_mul(input logic [GF_W-1:0] a, input logic [GF_W-1:0] b);
    logic [GF_W-1:0] product;
    logic [GF_W-1:0] shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < GF_W; bit_index++) begin
      if (b[bit_index]) begin
        product = product ^ shifted;
      end
      shifted = {shifted[GF_W-2:0], 1'b0} ^ (shifted[GF_W-1] ? GF_POLY : '0);
    end
    return product;
  endfunction

  // Inverses from the powers of x, built at elaboration; entry 0 is 0
  function automatic logic [255:0][GF_W-1:0] gf_inv_table();
    logic [254:0][GF_W-1:0] power;
    logic [255:0][GF_W-1:0] inverse;
    power[0] = 8'h01;
    for (int e = 1; e < 255; e++) begin
      power[e] = gf_mul(power[e-1], 8'h02);
    end
    inverse = '0;
    for (int e = 0; e < 255; e++) begin
      inverse[power[e]] = power[(255-e)%255];
    end
    return inverse;
  endfunction

endpackage

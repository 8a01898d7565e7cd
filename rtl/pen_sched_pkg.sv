// ============================================================================
// pen_sched_pkg.sv : internal types of the data-phase scheduler
// ============================================================================

package pen_sched_pkg;

  import pen_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PORT_CREDITS = 4;  // outstanding record or vstate reads
  localparam int unsigned CREDIT_W = $clog2(PORT_CREDITS + 1);
  localparam int unsigned DQ_CREDITS = 2;  // elimination queries not yet taken by the walk
  localparam int unsigned DQ_CREDIT_W = $clog2(DQ_CREDITS + 1);
  localparam int unsigned TAG_DEPTH = PORT_CREDITS + DQ_CREDITS;
  localparam int unsigned ITEM_DEPTH = 4;
  localparam int unsigned TOKEN_DEPTH = 8;
  localparam int unsigned OFFSET_W = 16;  // stripe or bitmap word offset
  localparam int unsigned PROD_W = IDX_W + STRIDE_W;
  localparam int unsigned HALF_W = IDX_W / 2;  // index bits of the low partial products
  localparam int unsigned STRIDE_HALF_W = STRIDE_W / 2;  // stride bits of the same
  localparam int unsigned PART_W = (IDX_W - HALF_W) + (STRIDE_W - STRIDE_HALF_W);
  localparam int unsigned PARTS = 4;
  localparam int unsigned ADDR_HALF_W = ADDR_W / 2;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_BITS = DATA_W;
  localparam int unsigned WORD_BIT_W = $clog2(WORD_BITS);
  localparam int unsigned STRIPE_SHIFT = 8;  // 256 bytes a stripe
  localparam int unsigned BEAT_SHIFT = 4;  // 16 bytes a beat
  localparam int unsigned STRIPE_BEAT_W = $clog2(STRIPE_BEATS);

  // ==========================================================================
  // Phase control
  // ==========================================================================

  typedef enum logic [1:0] {
    SCHED_IDLE = 2'd0,
    SCHED_RUN  = 2'd1,  // walking and issuing operations
    SCHED_WAIT = 2'd2   // END accepted, waiting for the symbol engine
  } sched_state_e;

  // ==========================================================================
  // Walks of a stripe, in the order they run
  // ==========================================================================

  typedef enum logic [2:0] {
    WALK_PASS1 = 3'd0,  // record entries from 0, pass-1 values
    WALK_SYND  = 3'd1,  // syndromes of the pivot sources
    WALK_COL   = 3'd2,  // pivot columns from their transforms
    WALK_PASS2 = 3'd3,  // record entries from rec_first, final values
    WALK_RESID = 3'd4   // residual checks of a CHECK job, from record word rec_len
  } walk_e;

  localparam int unsigned WALKS = 5;

  // Record read or elimination query in flight, in issue order
  typedef struct packed {
    walk_e               walk;
    logic [REC_W-1:0]    index;   // record entry, pivot source or column
    logic [STRIPE_W-1:0] stripe;
  } req_tag_t;

  // ==========================================================================
  // Walk items, one a record entry, syndrome, column or variable
  // ==========================================================================

  typedef enum logic [1:0] {
    ITEM_ENTRY = 2'd0,  // data phase: record entry, syndrome or residual with its row list
    ITEM_COL   = 2'd1,  // data phase: pivot column with its transform
    ITEM_VAR   = 2'd2,  // commit or bitmap phase: one variable
    ITEM_END   = 2'd3
  } item_kind_e;

  typedef struct packed {
    item_kind_e          kind;
    walk_e               walk;
    logic [IDX_W-1:0]    var_index;  // variable, or the check of a residual
    logic [REC_W-1:0]    entry;      // record entry or word, pivot source or column
    logic [STRIPE_W-1:0] stripe;
    gf2_vec_t            transform;
  } item_t;

  // Record response as queued for the walk
  typedef struct packed {
    logic ecc;
    rec_t rec;
  } rec_entry_t;

  // Variable state response as queued for the generator
  typedef struct packed {
    logic    ecc;
    vstate_t state;
  } var_entry_t;

  // ==========================================================================
  // Tokens, one a variable the generator looks at
  // ==========================================================================

  typedef enum logic [2:0] {
    TOK_HEAD   = 3'd0,  // the target of an entry, or a commit or bitmap variable
    TOK_MEMBER = 3'd1,  // another variable of the entry's check
    TOK_SKIP   = 3'd2,  // list position without a variable to add
    TOK_SYND   = 3'd3,  // syndrome named by a column's transform
    TOK_END    = 3'd4
  } token_kind_e;

  typedef struct packed {
    token_kind_e         kind;
    walk_e               walk;
    logic                read;    // a vstate response belongs to this token
    logic                last;    // last token of its entry
    logic                ecc;
    logic [IDX_W-1:0]    index;   // variable, or pivot source of TOK_SYND
    logic [REC_W-1:0]    entry;
    logic [STRIPE_W-1:0] stripe;
  } token_t;

  // ==========================================================================
  // Operation ahead of its address arithmetic
  // ==========================================================================

  // Base address of an operation, taken from the job at the last stage
  typedef enum logic [1:0] {
    BASE_NONE    = 2'd0,
    BASE_BLOCK   = 2'd1,
    BASE_SCRATCH = 2'd2,
    BASE_UNREC   = 2'd3
  } base_sel_e;

  // addr = base + index * stride + offset, and a COPY's dest is
  // block_base + dest_index * stride
  typedef struct packed {
    xop_kind_e           kind;
    base_sel_e           base;
    logic [IDX_W-1:0]    index;
    logic [OFFSET_W-1:0] offset;
    logic [IDX_W-1:0]    dest_index;
    logic [BEATS_W-1:0]  beats;
    logic [IDX_W-1:0]    seg;
    logic [STRIPE_W-1:0] stripe;
    logic                crc;
    logic                last_stripe;
    logic                chain;
    logic [SLOT_W-1:0]   src_slot;
    xgrp_t               grp;
    logic [DATA_W-1:0]   imm;
  } op_req_t;

  typedef struct packed {
    op_req_t           op;
    logic [PROD_W-1:0] prod;
    logic [PROD_W-1:0] dest_prod;
  } op_mul_t;

  // The same stage with each product as four partial products of index and
  // stride halves, ahead of the carry-save sum of the last stage. Part
  // 2 * i + s multiplies index half i by stride half s.
  typedef struct packed {
    op_req_t                      op;
    logic [ADDR_W-1:0]            base;
    logic [PARTS-1:0][PART_W-1:0] prod;
    logic [ADDR_W-1:0]            dest_base;
    logic [PARTS-1:0][PART_W-1:0] dest_prod;
  } op_part_t;

  // Base, offset and partial products at their weights, and a carry-save
  // row of their sum (sum word 1, carry word 0)
  typedef logic [5:0][ADDR_W-1:0] terms_t;
  typedef logic [1:0][ADDR_W-1:0] save_row_t;

  // ==========================================================================
  // RS program
  // ==========================================================================

  typedef enum logic [3:0] {
    RS_IDLE  = 4'd0,
    RS_WALK  = 4'd1,  // variable states of every segment
    RS_READ  = 4'd2,  // recovery matrix words of a received segment
    RS_WAIT  = 4'd3,
    RS_FETCH = 4'd4,  // one chain of groups for the segment
    RS_CLEAR = 4'd5,  // target slots of a stripe without any fetch
    RS_STORE = 4'd6,  // stores of a stripe, or commit copies
    RS_TEST  = 4'd7,  // residual slots of a CHECK job
    RS_END   = 4'd8
  } rs_state_e;

endpackage

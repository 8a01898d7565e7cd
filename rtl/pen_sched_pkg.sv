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
  localparam int unsigned ADDR_HIGH_W = ADDR_W - ADDR_HALF_W;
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

  // Multiply stage, each product as four partial products of index and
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

  // An address with its low half summed and the carry out of that half, and
  // its high half still a carry-save row
  typedef struct packed {
    logic                        carry;
    logic [ADDR_HALF_W-1:0]      low;
    logic [1:0][ADDR_HIGH_W-1:0] high;
  } split_sum_t;

  // Sum stage of the RS and RESUME programs, between the multiply stage and
  // the last stage, which adds the high halves
  typedef struct packed {
    op_req_t    op;
    split_sum_t addr;
    split_sum_t dest;
  } op_sum_t;

  // ==========================================================================
  // Address sums
  // ==========================================================================

  // Partial products of index and stride halves
  function automatic logic [PARTS-1:0][PART_W-1:0] partial_products(
      input logic [IDX_W-1:0] index, input logic [STRIDE_W-1:0] stride);
    logic [PARTS-1:0][PART_W-1:0] prod;
    prod[0] = PART_W'(index[HALF_W-1:0]) * PART_W'(stride[STRIDE_HALF_W-1:0]);
    prod[1] = PART_W'(index[HALF_W-1:0]) * PART_W'(stride[STRIDE_W-1:STRIDE_HALF_W]);
    prod[2] = PART_W'(index[IDX_W-1:HALF_W]) * PART_W'(stride[STRIDE_HALF_W-1:0]);
    prod[3] = PART_W'(index[IDX_W-1:HALF_W]) * PART_W'(stride[STRIDE_W-1:STRIDE_HALF_W]);
    return prod;
  endfunction

  // Carry-save row, three terms to a sum and a carry
  function automatic save_row_t carry_save(input logic [ADDR_W-1:0] a, input logic [ADDR_W-1:0] b,
                                           input logic [ADDR_W-1:0] c);
    save_row_t row;
    row[1] = a ^ b ^ c;
    row[0] = ((a & b) | (a & c) | (b & c)) << 1;
    return row;
  endfunction

  // Six terms reduced to a carry-save row
  function automatic save_row_t save_terms(input terms_t term);
    save_row_t row_a;
    save_row_t row_b;
    save_row_t row_c;
    row_a = carry_save(term[0], term[1], term[2]);
    row_b = carry_save(term[3], term[4], term[5]);
    row_c = carry_save(row_a[1], row_a[0], row_b[1]);
    return carry_save(row_c[1], row_c[0], row_b[0]);
  endfunction

  // Six terms summed by carry-save rows and then by two halves, the upper
  // one with and without the carry of the lower. The halves are separate
  // adders so that no carry chain spans the address. Synthesis built such a
  // chain just inside its own estimate, and the netlist missed 12.5 ns.
  function automatic logic [ADDR_W-1:0] sum_terms(input terms_t term);
    save_row_t                        row;
    logic      [       ADDR_HALF_W:0] low;
    // bit 0 only carries the 1 in
    /* verilator lint_off UNUSEDSIGNAL */
    logic      [ADDR_W-ADDR_HALF_W:0] high;
    logic      [ADDR_W-ADDR_HALF_W:0] high_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    row        = save_terms(term);
    low        = {1'b0, row[1][ADDR_HALF_W-1:0]} + {1'b0, row[0][ADDR_HALF_W-1:0]};
    high       = {row[1][ADDR_W-1:ADDR_HALF_W], 1'b0} + {row[0][ADDR_W-1:ADDR_HALF_W], 1'b0};
    high_carry = {row[1][ADDR_W-1:ADDR_HALF_W], 1'b1} + {row[0][ADDR_W-1:ADDR_HALF_W], 1'b1};
    return {
      low[ADDR_HALF_W] ? high_carry[ADDR_W-ADDR_HALF_W:1] : high[ADDR_W-ADDR_HALF_W:1],
      low[ADDR_HALF_W-1:0]
    };
  endfunction

  // Six terms summed up to the carry out of the low half
  function automatic split_sum_t split_sum(input terms_t term);
    save_row_t                  row;
    logic       [ADDR_HALF_W:0] low;
    split_sum_t                 split;
    row           = save_terms(term);
    low           = {1'b0, row[1][ADDR_HALF_W-1:0]} + {1'b0, row[0][ADDR_HALF_W-1:0]};
    split.carry   = low[ADDR_HALF_W];
    split.low     = low[ADDR_HALF_W-1:0];
    split.high[1] = row[1][ADDR_W-1:ADDR_HALF_W];
    split.high[0] = row[0][ADDR_W-1:ADDR_HALF_W];
    return split;
  endfunction

  // The high half added with the carry of the low half
  function automatic logic [ADDR_W-1:0] join_sum(input split_sum_t split);
    return {split.high[1] + split.high[0] + ADDR_HIGH_W'(split.carry), split.low};
  endfunction

  // Partial products placed at their weights
  function automatic logic [PARTS-1:0][ADDR_W-1:0] place_parts(
      input logic [PARTS-1:0][PART_W-1:0] prod);
    logic [PARTS-1:0][ADDR_W-1:0] placed;
    placed[0] = ADDR_W'(prod[0]);
    placed[1] = ADDR_W'(prod[1]) << STRIDE_HALF_W;
    placed[2] = ADDR_W'(prod[2]) << HALF_W;
    placed[3] = ADDR_W'(prod[3]) << (HALF_W + STRIDE_HALF_W);
    return placed;
  endfunction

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

  // ==========================================================================
  // RESUME program of an ELIM image
  // ==========================================================================

  localparam int unsigned RES_DEPTH = 4;  // entries between the record read and the generator
  localparam int unsigned RES_CREDIT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned RANK_LANES = 8;  // prefix counts formed a cycle
  localparam int unsigned RANK_STEPS = INACT_MAX / RANK_LANES;
  localparam int unsigned RANK_STEP_W = $clog2(RANK_STEPS + 1);

  typedef enum logic [1:0] {
    RW_SYND  = 2'd0,  // arrival list entries
    RW_COL   = 2'd1,  // new pivot columns in column order
    RW_TOUCH = 2'd2,  // touched list entries
    RW_END   = 2'd3
  } res_walk_e;

  // Entry in program order, as issued
  typedef struct packed {
    res_walk_e           walk;
    logic                first;   // first entry of its stripe
    logic [STRIPE_W-1:0] stripe;
    logic [INACT_W-1:0]  rank;    // rank of a column among the new pivots
  } res_tag_t;

  // Entry with its record word
  typedef struct packed {
    res_tag_t tag;
    logic     read;  // a variable state read was made for it
    logic     ecc;
    rec_t     rec;
  } res_entry_t;

  // Entry with the slot of its variable
  typedef struct packed {
    res_entry_t  entry;
    logic        vread;    // a vector read was made for it
    logic        var_ecc;
    state_slot_t slot;
  } res_item_t;

  typedef struct packed {
    logic     ecc;
    gf2_vec_t vec;
  } res_vec_t;

  // Lowest set column, found in groups of eight so that no chain of 128
  // priority stages forms
  function automatic logic [COL_W-1:0] lowest_column(input gf2_vec_t bits);
    logic [INACT_MAX/8-1:0] any;
    logic [      COL_W-4:0] group;
    logic [            7:0] octet;
    logic [            2:0] low;
    for (int g = 0; g < INACT_MAX / 8; g++) begin
      any[g] = |bits[g*8+:8];
    end
    group = '0;
    for (int g = INACT_MAX / 8 - 1; g >= 0; g--) begin
      if (any[g]) begin
        group = (COL_W - 3)'(g);
      end
    end
    octet = bits[group*8+:8];
    low   = '0;
    for (int b = 7; b >= 0; b--) begin
      if (octet[b]) begin
        low = 3'(b);
      end
    end
    return {group, low};
  endfunction

  // A touched variable that is newly determined and not written forms no
  // value and is skipped
  function automatic logic touch_skip(input rec_t rec, input logic [CNT_W-1:0] k,
                                      input logic restore_parity);
    return rec.chk_index[0] && (CNT_W'(rec.var_index) >= k) && !restore_parity;
  endfunction

  typedef enum logic [2:0] {
    RG_FIRST = 3'd0,  // first operation of an entry
    RG_PART  = 3'd1,  // partial value of an arrival
    RG_BITS  = 3'd2,  // syndromes of a column or column values of a variable
    RG_CLEAR = 3'd3,  // slot of an entry without a term
    RG_STORE = 3'd4
  } res_gen_e;

endpackage

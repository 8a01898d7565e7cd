// ============================================================================
// pen_pkg.sv : shared parameters and types of the codec
// ============================================================================

package pen_pkg;

  // ==========================================================================
  // Capacities (full-size defaults, overridden for reduced builds)
  // ==========================================================================

  localparam int unsigned SEG_MAX        = 16384;
  localparam int unsigned CHK_MAX        = 16384;
  localparam int unsigned EDGE_MAX       = 65536;
  localparam int unsigned PTR_MAX        = 32768;
  localparam int unsigned RECORD_MAX     = 16384;
  localparam int unsigned ERASED_MAX     = 4096;
  localparam int unsigned INACT_MAX      = 128;
  localparam int unsigned PROFILES       = 4;
  localparam int unsigned CONTEXTS       = 8;
  localparam int unsigned SLOTS          = 64;
  localparam int unsigned LANES          = 4;
  localparam int unsigned STRIPE_BEATS   = 16;
  localparam int unsigned RS_N_MAX       = 255;
  localparam int unsigned RS_R_MAX       = 32;
  localparam int unsigned RD_OUTSTANDING = 16;
  localparam int unsigned RD_SIDE_IDS    = 4;   // IDs a requester other than the data path holds
  localparam int unsigned WR_OUTSTANDING = 8;
  localparam int unsigned RD_BURST_MAX   = 16;
  localparam int unsigned WR_BURST_MAX   = 64;
  localparam int unsigned RETRY_MAX      = 15;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned ADDR_W   = 40;
  localparam int unsigned DATA_W   = 128;
  localparam int unsigned STRB_W   = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned IDX_W    = 14;  // segment or check index
  localparam int unsigned CNT_W    = 15;  // counts up to SEG_MAX
  localparam int unsigned EDGE_W   = 16;  // edge pool address
  localparam int unsigned EOFS_W   = 17;  // edge offset, 0 to EDGE_MAX
  localparam int unsigned PTR_W    = 15;  // pointer pool address
  localparam int unsigned ORD_W    = 14;  // erased ordinal, also past 4,096
  localparam int unsigned REC_W    = 14;  // record index
  localparam int unsigned INACT_W  = 8;   // inactivation count, 0 to 128
  localparam int unsigned SLOT_W   = 6;
  localparam int unsigned BEATS_W  = 13;  // read command length, up to 4,097 beats
  localparam int unsigned WBEATS_W = 7;   // write command length, up to 64 beats
  localparam int unsigned SEQ_W    = 16;
  localparam int unsigned TAG_W    = 16;
  localparam int unsigned RING_W   = 12;  // ring index, up to 4,096 entries
  localparam int unsigned PROF_W   = 2;
  localparam int unsigned SIZE_W   = 17;  // segment size T, up to 65,536
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned STRIPE_W = 8;   // stripe number, up to 256 a segment
  localparam int unsigned GF_W     = 8;
  localparam int unsigned IORD_W   = $clog2(ERASED_MAX);  // coefficient vector address
  localparam int unsigned COL_W    = $clog2(INACT_MAX);   // inactive column
  localparam int unsigned RS_COL_W = 8;                   // RS segment index
  localparam int unsigned RS_GRP_W = $clog2(RS_R_MAX / LANES);
  localparam int unsigned RS_RES_W = $clog2(RS_R_MAX + 1);  // RS residual checks
  localparam int unsigned LABEL_W  = 32;  // check label of location
  localparam int unsigned LOC_W    = 8;   // located segments of a job
  localparam int unsigned GEN_W    = 32;  // generation of a state image
  localparam int unsigned IDENT_W  = 32;  // profile identity
  localparam int unsigned CRC_W    = 32;

  // ==========================================================================
  // Memory port numbering
  // ==========================================================================

  localparam int unsigned RD_PORTS  = 5;
  localparam int unsigned RDP_DESC  = 0;
  localparam int unsigned RDP_LOAD  = 1;
  localparam int unsigned RDP_ERAS  = 2;
  localparam int unsigned RDP_DATA  = 3;
  localparam int unsigned RDP_STATE = 4;

  localparam int unsigned WR_PORTS  = 3;
  localparam int unsigned WRP_CPL   = 0;
  localparam int unsigned WRP_DATA  = 1;
  localparam int unsigned WRP_STATE = 2;

  // Units that report SEC-DED events to the register file
  localparam int unsigned ECC_SRCS     = 7;
  localparam int unsigned ECC_AXI      = 0;
  localparam int unsigned ECC_CODEMEM  = 1;
  localparam int unsigned ECC_PEEL     = 2;
  localparam int unsigned ECC_XENG     = 3;
  localparam int unsigned ECC_INACT    = 4;
  localparam int unsigned ECC_GFINV    = 5;
  localparam int unsigned ECC_SCRUB    = 6;
  localparam int unsigned ECC_CNT_W    = 3;

  // ==========================================================================
  // Codes seen by software
  // ==========================================================================

  typedef enum logic [7:0] {
    OPC_LOAD   = 8'h01,
    OPC_DECODE = 8'h02,
    OPC_ENCODE = 8'h03,
    OPC_ABORT  = 8'h04,
    OPC_RESUME = 8'h05
  } opcode_e;

  typedef enum logic [7:0] {
    OUT_COMPLETE       = 8'h00,
    OUT_PARTIAL        = 8'h01,
    OUT_CRC_ERROR      = 8'h02,
    OUT_BUS_ERROR      = 8'h03,
    OUT_ECC_ERROR      = 8'h04,
    OUT_ABORTED        = 8'h05,
    OUT_BAD_DESC       = 8'h06,
    OUT_PROFILE_INVAL  = 8'h07,
    OUT_SCRATCH_SMALL  = 8'h08,
    OUT_POOL_CONFLICT  = 8'h09,
    OUT_NOT_FOUND      = 8'h0A,
    OUT_ERRORS_DET     = 8'h0B,
    OUT_BAD_STATE      = 8'h0C
  } outcome_e;

  typedef enum logic [7:0] {
    KIND_NONE   = 8'h00,
    KIND_BINARY = 8'h01,
    KIND_RS     = 8'h02
  } prof_kind_e;

  // ==========================================================================
  // Register file to job queue
  // ==========================================================================

  typedef struct packed {
    logic              enable;
    logic [ADDR_W-1:0] sq_base;
    logic [3:0]        sq_log2;
    logic [RING_W-1:0] sq_tail;
    logic              sq_reset;   // pulse: SQ base or size written
    logic [ADDR_W-1:0] cq_base;
    logic [3:0]        cq_log2;
    logic [RING_W-1:0] cq_tail;
    logic              cq_reset;   // pulse: CQ base or size written
  } cfg_t;

  // Phase of the running coding job, as JOB_STATUS.PHASE shows it
  typedef enum logic [3:0] {
    JP_NONE         = 4'h0,
    JP_STRUCTURE    = 4'h1,
    JP_INVERSION    = 4'h2,
    JP_SCRATCH      = 4'h3,
    JP_DATA         = 4'h4,
    JP_LOCATION     = 4'h5,
    JP_MARK         = 4'h6,
    JP_COMMIT       = 4'h7,
    JP_BITMAP_CHECK = 4'h8,
    JP_BITMAP       = 4'h9,
    JP_RECORD       = 4'hA,
    JP_STATE_CLEAR  = 4'hB,  // generation word cleared, DECODE with KEEP
    JP_STATE_LOAD   = 4'hC,  // state-in read and checked, RESUME
    JP_STATE_SAVE   = 4'hD   // state image written, KEEP
  } job_phase_e;

  typedef struct packed {
    logic [RING_W-1:0] sq_head;
    logic [RING_W-1:0] cq_head;
    logic              cq_phase;
    logic              busy;
    logic              idle;
    logic              ring_error;
    logic [3:0]        contexts;
    logic              job_valid;
    logic [SEQ_W-1:0]  job_seq;
    job_phase_e        job_phase;
    logic [3:0]        job_attempt;
  } jq_stat_t;

  // One pulse a completion record, after its B response
  typedef struct packed {
    logic           done;
    logic           irq;
    outcome_e       outcome;
    logic [15:0]    recovered;
    logic [15:0]    restored;
    logic [15:0]    unrecovered;
    logic [15:0]    crc_failures;
    logic [7:0]     attempts;
    logic [LOC_W-1:0] located;
    logic           resume;      // record of a RESUME
    logic           kept;        // record with KEPT set
    logic           bus_error;
    logic           ring_error;
  } jq_evt_t;

  // ==========================================================================
  // Jobs
  // ==========================================================================

  typedef struct packed {
    logic               trailers;
    logic               restore_parity;
    logic               irq;
    logic               check;     // errors-and-erasures decoding
    logic               keep;      // write a state image
  } job_flags_t;

  // A coding job as dispatched to the datapath, with its profile's shape
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    opcode_e             opcode;
    logic [PROF_W-1:0]   profile;
    job_flags_t          flags;
    logic [3:0]          retry_limit;
    logic [3:0]          attempt;      // 0 for the first structure phase
    logic                crc_erase;    // segments that failed their CRC are erased
    logic [SIZE_W-1:0]   seg_size;     // T in bytes
    logic [STRIDE_W-1:0] stride;
    logic [ADDR_W-1:0]   block_base;
    logic [ADDR_W-1:0]   erasure_addr;
    logic [ADDR_W-1:0]   unrec_addr;
    logic [ADDR_W-1:0]   scratch_base;
    logic [15:0]         scratch_slots;
    logic [ADDR_W-1:0]   state_in;     // RESUME
    logic [ADDR_W-1:0]   state_out;    // KEEP
    prof_kind_e          kind;
    logic [CNT_W-1:0]    n;
    logic [CNT_W-1:0]    k;
    logic [CNT_W-1:0]    m;
  } job_t;

  // ==========================================================================
  // Profiles
  // ==========================================================================

  typedef struct packed {
    logic [PROF_W-1:0] slot;
    logic [ADDR_W-1:0] image_addr;
    logic [EDGE_W-1:0] edge_base;
    logic [PTR_W-1:0]  ptr_base;
  } load_cmd_t;

  typedef struct packed {
    logic               valid;
    prof_kind_e         kind;
    logic [CNT_W-1:0]   n;
    logic [CNT_W-1:0]   k;
    logic [CNT_W-1:0]   m;
    logic [EOFS_W-1:0]  edges;
    logic [EDGE_W-1:0]  edge_base;
    logic [PTR_W-1:0]   ptr_base;
    logic [IDENT_W-1:0] identity;  // CRC of every beat the load read
  } prof_info_t;

  // Column list of a variable or row list of a check
  typedef struct packed {
    logic [PROF_W-1:0] slot;
    logic [IDX_W-1:0]  index;
  } lk_req_t;

  typedef struct packed {
    logic [IDX_W-1:0] index;
    logic             last;
    logic             empty;      // list has no entry; index is not valid
    logic             ecc_error;  // uncorrectable word in the list or its pointers
  } lk_rsp_t;

  // ==========================================================================
  // Memory ports
  // ==========================================================================

  // Read of beats consecutive 16-byte beats from a 16-byte-aligned address
  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [BEATS_W-1:0] beats;
  } rd_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              bus_error;  // SLVERR or DECERR on this beat
    logic              ecc_error;  // uncorrectable in the reorder buffer
    logic              last;       // last beat of the command
  } rd_rsp_t;

  // Write of up to 64 beats; its beats follow on the beat channel
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [WBEATS_W-1:0] beats;
  } wr_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wr_beat_t;

  typedef struct packed {
    logic bus_error;
  } wr_rsp_t;

  // ==========================================================================
  // Structure phase
  // ==========================================================================

  typedef struct packed {
    logic [IDX_W-1:0] var_index;
    logic [IDX_W-1:0] chk_index;
  } rec_t;

  typedef struct packed {
    logic             erased;
    logic             resolved;
    logic             inactive;
    logic             zero_vec;
    logic [ORD_W-1:0] ordinal;
    logic [REC_W-1:0] rec_index;
  } vstate_t;

  typedef struct packed {
    logic [CNT_W-1:0]   erased;
    logic [CNT_W-1:0]   erased_source;  // erased variables below k
    logic [CNT_W-1:0]   resolved;    // erased variables determined
    logic [REC_W:0]     rec_len;
    logic [REC_W:0]     rec_first;   // record entries before the first inactivation
    logic [INACT_W-1:0] inactivations;
    logic [INACT_W-1:0] rank;
    logic               cap_erasures;
    logic               cap_inact;
    logic               stalled;     // ripple emptied with erased variables left
    logic [CNT_W-1:0]   residual;    // residual checks, listed from record word rec_len
    logic               bus_error;
    logic               ecc_error;
  } peel_sum_t;

  // Command to the coefficient vectors of pen_inact
  typedef enum logic [2:0] {
    INACT_UNIT  = 3'd0,  // vector of ordinal := unit vector of column
    INACT_TERM  = 3'd1,  // accumulator ^= vector of ordinal
    INACT_STORE = 3'd2,  // vector of ordinal := accumulator; accumulator := 0
    INACT_ROW   = 3'd3,  // accumulator to pen_dense as the row of check tag
    INACT_TEST  = 3'd4,  // vector of ordinal to the determinacy test, with tag
    INACT_LABEL = 3'd5,  // label array ^= label on every column set in vector of ordinal
    INACT_LSEND = 3'd6,  // label array entries 0 to 127 to pen_dense
    INACT_VROW  = 3'd7   // vector of ordinal to pen_dense as the row of check tag
  } inact_op_e;

  typedef logic [INACT_MAX-1:0] gf2_vec_t;

  typedef struct packed {
    inact_op_e         op;
    logic [IORD_W-1:0] ordinal;
    logic [COL_W-1:0]  column;   // INACT_UNIT
    logic [IDX_W-1:0]  tag;      // INACT_ROW, INACT_VROW: check, INACT_TEST: variable
    logic [LABEL_W-1:0] label;   // INACT_LABEL
  } inact_cmd_t;

  // Determinacy test result of pen_dense
  typedef struct packed {
    logic [IDX_W-1:0] tag;
    logic             determined;
    logic             touched;     // the vector has a bit on a pivot column
  } dense_test_t;

  // Elimination result of column and pivot source index
  typedef struct packed {
    logic             pivot;       // column index is a pivot column
    logic             determined;  // pivot row without free columns
    logic [IDX_W-1:0] var_index;   // inactive variable of the column
    gf2_vec_t         transform;   // pivot sources summing to the column's pivot row
    logic [IDX_W-1:0] src_check;   // check of pivot source index
    logic [LABEL_W-1:0] src_label; // location label of pivot source index
  } dense_info_t;

  // Result of a location phase
  typedef enum logic [1:0] {
    LOC_NONE = 2'd0,  // no received segment matches the target
    LOC_ONE  = 2'd1,  // exactly one matches
    LOC_MANY = 2'd2   // more than one matches
  } loc_match_e;

  typedef struct packed {
    loc_match_e       match;
    logic [IDX_W-1:0] seg;        // the matching segment with LOC_ONE
    logic             ecc_error;
  } loc_res_t;

  // ==========================================================================
  // RS structure phase
  // ==========================================================================

  // Word of a slot's RS table in the column-order edge pool
  typedef struct packed {
    logic [PROF_W-1:0] slot;
    logic [EDGE_W-1:0] offset;
  } tab_req_t;

  typedef struct packed {
    logic [15:0] data;
    logic        ecc_error;
  } tab_rsp_t;

  typedef struct packed {
    logic                ok;        // every erased segment is determined
    logic [RS_RES_W-1:0] residual;  // residual checks of a CHECK job, n - k - e
    logic                ecc_error;
  } gfinv_res_t;

  // Residual check values at one byte of a stripe, check q in byte q
  typedef logic [RS_R_MAX-1:0][GF_W-1:0] gf_syn_t;

  // Four coefficients of the recovery matrix: targets 4 group to 4 group + 3
  // for received segment column
  typedef struct packed {
    logic [RS_COL_W-1:0] column;
    logic [RS_GRP_W-1:0] group;
  } gfm_req_t;

  typedef struct packed {
    logic [LANES-1:0][GF_W-1:0] coef;
    logic                       ecc_error;
  } gfm_rsp_t;

  // ==========================================================================
  // Data phase
  // ==========================================================================

  typedef enum logic [1:0] {
    PH_DATA         = 2'd0,
    PH_COMMIT       = 2'd1,
    PH_BITMAP       = 2'd2,
    PH_BITMAP_CHECK = 2'd3   // bitmap walk that writes nothing
  } phase_e;

  typedef enum logic [2:0] {
    XOP_FETCH  = 3'd0,  // read a stripe from memory into target slots
    XOP_SLOT   = 3'd1,  // read a slot into target slots
    XOP_STORE  = 3'd2,  // write a slot to memory
    XOP_COPY   = 3'd3,  // copy a whole segment, generating its trailer
    XOP_BITMAP = 3'd4,  // write one immediate beat
    XOP_END    = 3'd5,  // end of the phase
    XOP_TEST   = 3'd6   // test a slot for zero, residual check seg
  } xop_kind_e;

  typedef struct packed {
    logic [LANES-1:0]             valid;
    logic [LANES-1:0]             load;    // overwrite instead of accumulate
    logic [LANES-1:0][SLOT_W-1:0] slot;
    logic [LANES-1:0][GF_W-1:0]   coef;
  } xgrp_t;

  typedef struct packed {
    xop_kind_e            kind;
    logic [ADDR_W-1:0]    addr;       // source of FETCH and COPY, target of STORE and BITMAP
    logic [ADDR_W-1:0]    dest;       // target of COPY
    logic [BEATS_W-1:0]   beats;      // payload beats
    logic [IDX_W-1:0]     seg;        // segment of a FETCH, check of a TEST
    logic [STRIPE_W-1:0]  stripe;
    logic                 crc;        // FETCH of a received segment with trailers
    logic                 last_stripe;
    logic                 chain;      // another group follows for the same source
    logic [SLOT_W-1:0]    src_slot;   // source of XOP_SLOT, slot of XOP_STORE
    xgrp_t                grp;
    logic [DATA_W-1:0]    imm;        // data of XOP_BITMAP
  } xop_t;

  typedef struct packed {
    logic             crc_error;
    logic [CNT_W-1:0] crc_failures;
    logic             check_error;  // a residual check was not zero
    logic             bus_error;
    logic             ecc_error;
  } xres_t;

  typedef struct packed {
    logic             bus_error;
    logic             ecc_error;
    logic             crc_error;
    logic [CNT_W-1:0] crc_failures;
    logic             check_error;  // a residual check was not zero
    logic [15:0]      recovered;
    logic [15:0]      restored;
    logic [15:0]      unrecovered;
    logic             incomplete;   // a segment the job should write was not determined
  } sched_res_t;

  // ==========================================================================
  // State images of type-II hybrid ARQ
  // ==========================================================================

  // verilog_format: off
  localparam logic [31:0]      STATE_MAGIC       = 32'h5045_4E53;
  localparam logic [7:0]       STATE_VERSION     = 8'd1;
  localparam int unsigned      STATE_HDR_BEATS   = 4;
  localparam int unsigned      STATE_BITMAP_MAX  = SEG_MAX / DATA_W;     // beats of one bitmap
  localparam int unsigned      STATE_BODY_MAX    = 1 + ERASED_MAX + ERASED_MAX / 4;  // 5,121 beats
  localparam int unsigned      STATE_IMAGE_MAX   = STATE_HDR_BEATS + 2 * STATE_BITMAP_MAX +
                                                   STATE_BODY_MAX;       // 5,381 beats
  localparam int unsigned      STATE_AREA_BYTES  = STATE_IMAGE_MAX * STRB_W;  // 86,096
  localparam int unsigned      SBEATS_W          = $clog2(STATE_IMAGE_MAX + 1);
  localparam int unsigned      ENTRIES_PER_BEAT  = DATA_W / 32;          // body entry words a beat
  localparam int unsigned      KEEP_GEN_SLOTS    = 1;  // scratch slot 0 holds the generation word
  localparam logic [GEN_W-1:0] GEN_NONE          = '0;  // cleared word, never an image's generation
  // verilog_format: on

  // Statistics counters of RESUME jobs and kept images
  localparam logic [11:0] STAT_RESUME_OFS = 12'h0F0;
  localparam logic [11:0] STAT_KEPT_OFS   = 12'h0F4;

  typedef enum logic [7:0] {
    STATE_NONE     = 8'h00,
    STATE_ELIM     = 8'h01,  // reduced elimination state of the open set
    STATE_ERASURES = 8'h02   // invalid and open sets only
  } state_kind_e;

  // Header of an image, four beats. Byte o of the image is bits 8 o + 7 to
  // 8 o, so the last field listed is at offset 0.
  typedef struct packed {
    logic [CRC_W-1:0]    crc;             // 0x3C
    logic [15:0]         reserved_3a;
    logic [15:0]         body_beats;      // 0x38
    logic [7:0]          free_columns;    // 0x34
    logic [7:0]          inactivations;
    logic [15:0]         invalid_count;
    logic [15:0]         open_count;      // 0x30
    logic [15:0]         erased;
    logic [23:0]         reserved_2d;
    logic [ADDR_W-1:0]   scratch_base;    // 0x28
    logic [23:0]         reserved_25;
    logic [ADDR_W-1:0]   block_base;      // 0x20
    logic [31:0]         reserved_1c;
    logic [7:0]          reserved_1b;
    logic [STRIDE_W-1:0] stride;          // 0x18
    logic [14:0]         reserved_14;
    logic [SIZE_W-1:0]   seg_size;        // 0x14
    logic [15:0]         k;               // 0x10
    logic [15:0]         n;
    logic [IDENT_W-1:0]  identity;        // 0x0C
    logic [GEN_W-1:0]    generation;      // 0x08
    logic [5:0]          reserved_06;
    logic                restore_parity;  // 0x04
    logic                trailers;
    logic [5:0]          reserved_05;
    logic [PROF_W-1:0]   profile;
    state_kind_e         kind;
    logic [7:0]          version;
    logic [31:0]         magic;           // 0x00
  } state_hdr_t;

  // Generation word, the first beat of scratch slot 0
  typedef struct packed {
    logic [63:0]      reserved;
    logic [CRC_W-1:0] crc;
    logic [GEN_W-1:0] generation;
  } gen_word_t;

  // Work slot that holds the partial value of an open variable
  typedef enum logic [1:0] {
    QSLOT_NONE = 2'd0,  // the value is zero: a free inactive variable
    QSLOT_A    = 2'd1,  // work slot ordinal
    QSLOT_B    = 2'd2   // work slot erased + ordinal
  } qslot_e;

  // Slot of an open variable, kept in rec_index of its variable state
  // during a RESUME
  typedef struct packed {
    qslot_e            slot;
    logic [IORD_W-1:0] ordinal;  // ordinal of the job that numbered the slots
  } state_slot_t;

  // Body entry word of one open variable, four to a beat
  typedef struct packed {
    logic [3:0]       reserved;
    state_slot_t      slot;
    logic [IDX_W-1:0] index;
  } state_entry_t;

  // Fields of the image loaded last, from pen_state
  typedef struct packed {
    state_kind_e        kind;
    logic [GEN_W-1:0]   generation;
    logic [CNT_W-1:0]   erased;         // numbers the work slot pairs
    logic [CNT_W-1:0]   open_count;
    logic [INACT_W-1:0] inactivations;
    logic [INACT_W-1:0] free_count;
    gf2_vec_t           free;           // free columns
  } state_info_t;

  typedef struct packed {
    logic bad;        // BAD_STATE
    logic bus_error;
    logic ecc_error;
  } state_res_t;

  // The save chooses its slot and free-column rules by source, the kind of
  // state-in, because a RESUME from an ERASURES image leaves its variable
  // state as a DECODE does.
  typedef struct packed {
    state_kind_e        kind;           // kind of the image written
    state_kind_e        source;         // kind of state-in, STATE_NONE for a DECODE
    logic [CNT_W-1:0]   erased;
    logic [INACT_W-1:0] inactivations;
  } state_save_cmd_t;

  // Structure phase of a RESUME. The arrival list takes record words 0 to
  // arrivals - 1 and the touched list the words after it.
  typedef struct packed {
    logic [CNT_W-1:0]   used;        // arrivals taken as received
    logic [CNT_W-1:0]   arrivals;    // used arrivals of the open set
    logic [INACT_W-1:0] new_pivots;
    logic [CNT_W-1:0]   touched;
    logic [CNT_W-1:0]   determined;  // newly determined variables
    logic               bus_error;
    logic               ecc_error;
  } resume_sum_t;

  localparam logic [IDX_W-1:0] NO_SOURCE = '1;  // arrival whose row added no pivot

  // ==========================================================================
  // Functions
  // ==========================================================================

  // Check label in three steps, one a pipeline stage
  localparam logic [LABEL_W-1:0] LABEL_SEED   = 32'h9E37_0000;
  localparam logic [LABEL_W-1:0] LABEL_MULT_A = 32'h7FEB_352D;
  localparam logic [LABEL_W-1:0] LABEL_MULT_B = 32'h846C_A68B;

  function automatic logic [LABEL_W-1:0] label_step_a(input logic [IDX_W-1:0] check);
    logic [LABEL_W-1:0] x;
    x = LABEL_SEED | LABEL_W'(check);
    x = x ^ (x >> 16);
    return x * LABEL_MULT_A;
  endfunction

  function automatic logic [LABEL_W-1:0] label_step_b(input logic [LABEL_W-1:0] x);
    logic [LABEL_W-1:0] y;
    y = x ^ (x >> 15);
    return y * LABEL_MULT_B;
  endfunction

  function automatic logic [LABEL_W-1:0] label_step_c(input logic [LABEL_W-1:0] x);
    return x ^ (x >> 16);
  endfunction

  // Check bits of an extended Hamming code over w data bits
  function automatic int unsigned secded_bits(input int unsigned w);
    int unsigned r;
    r = 1;
    while ((1 << r) < (w + r + 1)) begin
      r++;
    end
    return r + 1;
  endfunction

endpackage

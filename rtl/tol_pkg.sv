// =============================================================================
// tol_pkg.sv : Toliman-BP shared types, formats and limits
// =============================================================================

package tol_pkg;

  // ===========================================================================
  // Limits of the full-size instance
  // ===========================================================================
  localparam int unsigned N_MAX          = 1152;  // data qubits
  localparam int unsigned M_MAX          = 576;   // checks per type
  localparam int unsigned W_MAX          = 12;    // rounds per window
  localparam int unsigned G_MAX          = 36;    // groups per type
  localparam int unsigned K_MAX          = 64;    // logical masks per type
  localparam int unsigned NCP            = 32;    // check processors per engine
  localparam int unsigned NLANE          = 2 * NCP;
  localparam int unsigned NBANK          = NLANE;
  localparam int unsigned ROW_COLS_MAX   = 8;     // data columns per row
  localparam int unsigned SLOTS_ROW_MAX  = ROW_COLS_MAX / 2 + 1;
  localparam int unsigned RING_ROUNDS    = 24;
  localparam int unsigned MSG_WORDS_MAX  = 1152;  // message memory slot words
  localparam int unsigned SAMPLES_MAX    = N_MAX + M_MAX;
  localparam int unsigned BEATS_TYPE_MAX = (SAMPLES_MAX + 7) / 8;

  // ===========================================================================
  // Index widths, sized for the full-size limits
  // ===========================================================================
  localparam int unsigned QUBIT_W    = 11;  // 0 .. N_MAX-1, 0x7FF = unused column
  localparam int unsigned CHECK_W    = 10;  // 0 .. M_MAX-1
  localparam int unsigned SIDX_W     = 11;  // sample index 0 .. SAMPLES_MAX-1
  localparam int unsigned BEAT_W     = 8;   // sample index / 8
  localparam int unsigned ROUND_W    = 4;   // round within a window
  localparam int unsigned GROUP_W    = 6;
  localparam int unsigned POS_W      = 5;   // row position in a group
  localparam int unsigned SLOTCNT_W  = 3;   // slots per row, 2 .. 5
  localparam int unsigned LIN_W      = 14;  // data linear index t*N + q
  localparam int unsigned VAR_W      = 15;  // window variable index
  localparam int unsigned MSGADR_W   = 11;  // message memory slot address
  localparam int unsigned SLOT_W     = 5;   // ring slot
  localparam int unsigned TAG_W      = 16;  // round tag
  localparam int unsigned SEQ_W      = 16;  // internal round sequence
  localparam int unsigned CYCLE_W    = 32;  // free-running cycle counter
  localparam int unsigned ITER_W     = 8;
  localparam int unsigned RESTART_W  = 4;
  localparam int unsigned EPOCH_W    = 2;
  localparam int unsigned COLUMN_NONE = (1 << QUBIT_W) - 1;

  // ===========================================================================
  // Number formats
  // ===========================================================================
  // sample    16-bit signed, 12 fractional bits, units of sqrt(pi)
  // wrapped   13-bit signed Q1.12 in [-1, 1)
  // noise c   16-bit unsigned Q8.8
  // LLR       10-bit signed Q8.2, priors and posteriors
  // message    8-bit signed Q6.2
  localparam int unsigned SAMPLE_W  = 16;
  localparam int unsigned XW_W      = 13;
  localparam int unsigned NOISE_W   = 16;
  localparam int unsigned LLR_W     = 10;
  localparam int unsigned MSG_W     = 8;
  localparam int signed   LLR_MAX   = 511;   // +127.75
  localparam int signed   MSG_MAX   = 127;   // +31.75
  localparam int unsigned NOISE_C_MIN = 1986;   // sigma 0.45
  localparam int unsigned NOISE_C_MAX = 17872;  // sigma 0.15

  typedef logic signed [LLR_W-1:0]   llr_t;
  typedef logic signed [MSG_W-1:0]   msg_t;
  typedef logic signed [XW_W-1:0]    xw_t;
  typedef logic        [NOISE_W-1:0] noise_t;

  // ===========================================================================
  // Input stream, 128-bit beats
  // ===========================================================================
  localparam int unsigned TDATA_IN_W  = 128;
  localparam int unsigned TUSER_W     = 45;
  localparam int unsigned TU_TAG_LSB  = 0;
  localparam int unsigned TU_TYPE_LSB = 16;
  localparam int unsigned TU_TYPE_W   = 2;
  localparam int unsigned TU_IDX_LSB  = 18;
  localparam int unsigned TU_CLIP_LSB = 29;
  localparam int unsigned TU_LEAK_LSB = 37;

  typedef enum logic [TU_TYPE_W-1:0] {
    TYPE_X = 2'd0,
    TYPE_Z = 2'd1
  } pauli_e;

  // ===========================================================================
  // Output stream, 64-bit record beats
  // ===========================================================================
  localparam int unsigned TDATA_OUT_W = 64;

  // header beat 0
  localparam int unsigned HDR0_WINDOW_LSB = 0;   // 32 bits
  localparam int unsigned HDR0_TAG_LSB    = 32;  // 16 bits
  localparam int unsigned HDR0_COMMIT_LSB = 48;  // 4 bits
  localparam int unsigned HDR0_LENGTH_LSB = 52;  // 4 bits
  localparam int unsigned HDR0_FINAL_BIT  = 56;

  // header beat 1
  localparam int unsigned HDR1_ITER_X_LSB      = 0;   // 8 bits
  localparam int unsigned HDR1_ITER_Z_LSB      = 8;   // 8 bits
  localparam int unsigned HDR1_RESTART_X_LSB   = 16;  // 4 bits
  localparam int unsigned HDR1_RESTART_Z_LSB   = 20;  // 4 bits
  localparam int unsigned HDR1_ERASED_LSB      = 24;  // 4 bits
  localparam int unsigned HDR1_CONV_X_BIT      = 28;
  localparam int unsigned HDR1_CONV_Z_BIT      = 29;
  localparam int unsigned HDR1_UNCONV_X_BIT    = 30;
  localparam int unsigned HDR1_UNCONV_Z_BIT    = 31;
  localparam int unsigned HDR1_BUDGET_X_BIT    = 32;
  localparam int unsigned HDR1_BUDGET_Z_BIT    = 33;
  localparam int unsigned HDR1_CORRECTED_X_BIT = 34;
  localparam int unsigned HDR1_CORRECTED_Z_BIT = 35;
  localparam int unsigned HDR1_FAILED_X_BIT    = 36;
  localparam int unsigned HDR1_FAILED_Z_BIT    = 37;
  localparam int unsigned HDR1_REASON_X_LSB    = 38;  // 2 bits
  localparam int unsigned HDR1_REASON_Z_LSB    = 40;  // 2 bits
  localparam int unsigned HDR1_SATISFIED_X_BIT = 42;
  localparam int unsigned HDR1_SATISFIED_Z_BIT = 43;

  // ===========================================================================
  // AXI ports
  // ===========================================================================
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W  = 20;
  localparam int unsigned AXI_DATA_W  = 64;
  localparam int unsigned AXI_ID_W    = 4;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ===========================================================================
  // Register map, byte addresses
  // ===========================================================================
  localparam logic [AXIL_ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION     = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL        = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS      = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_CRC_EXPECT  = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_CRC_VALUE   = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CODE_N      = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CODE_X      = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CODE_Z      = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_WINDOW  = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_ALGO    = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_ITER    = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_LATENCY = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_BUDGET  = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_COST    = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_INGEST  = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_RATE    = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_WINDOWS     = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ROUNDS      = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_LATENCY_MAX = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_ITER_LEN    = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER0    = 12'h100;

  localparam logic [31:0] ID_VALUE      = 32'h544F_4C42;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // CTRL bits
  localparam int unsigned CTRL_ENABLE    = 0;
  localparam int unsigned CTRL_FLUSH     = 1;
  localparam int unsigned CTRL_DRAIN     = 2;
  localparam int unsigned CTRL_SWAP      = 3;
  localparam int unsigned CTRL_CRC_CLEAR = 4;

  // post-processing fields
  localparam int unsigned ALGO_OSD      = 2;   // CFG_ALGO
  localparam int unsigned CODE_COLW_LSB = 12;  // CODE_X and CODE_Z, 4 bits
  localparam int unsigned CODE_COLW_W   = 4;

  // ===========================================================================
  // Fault classes, one counter and one interrupt bit each
  // ===========================================================================
  typedef enum logic [3:0] {
    FAULT_CLIPPED     = 4'd0,
    FAULT_LEAK        = 4'd1,
    FAULT_MISSING     = 4'd2,
    FAULT_LATE        = 4'd3,
    FAULT_DUP_BEAT    = 4'd4,
    FAULT_MALFORMED   = 4'd5,
    FAULT_CORRUPT_TAG = 4'd6,
    FAULT_RESYNC      = 4'd7,
    FAULT_OVERFLOW    = 4'd8,
    FAULT_CLAMPED     = 4'd9,
    FAULT_CRC         = 4'd10,
    FAULT_SWAP_REFUSE = 4'd11,
    FAULT_UNCONVERGED = 4'd12,
    FAULT_TABLE_WRITE = 4'd13,
    FAULT_FLUSHED     = 4'd14
  } fault_e;

  localparam int unsigned FAULT_NUM = 15;

  // interrupt bits above the fault classes
  localparam int unsigned IRQ_WINDOW    = 15;
  localparam int unsigned IRQ_SWAP_DONE = 16;
  localparam int unsigned IRQ_DRAIN     = 17;
  localparam int unsigned IRQ_NUM       = 20;

  // event classes above the interrupt bits, one counter and one interrupt bit each
  localparam int unsigned EVENT_OSD_CORRECTED = 18;
  localparam int unsigned EVENT_OSD_FAILED    = 19;

  // counter i at REG_COUNTER0 + 4i, none behind the interrupt bits 15 to 17
  localparam int unsigned COUNTER_NUM = 20;
  localparam logic [COUNTER_NUM-1:0] COUNTER_MAPPED = {2'b11, 3'b000, {FAULT_NUM{1'b1}}};

  // ===========================================================================
  // Table memory map, AXI4 byte address fields
  // ===========================================================================
  // [19] copy, [18] type, [17:15] table, [14:3] word, [2:0] byte
  localparam int unsigned TAB_COPY_BIT  = 19;
  localparam int unsigned TAB_TYPE_BIT  = 18;
  localparam int unsigned TAB_SEL_LSB   = 15;
  localparam int unsigned TAB_SEL_W     = 3;
  localparam int unsigned TAB_INDEX_LSB = 3;
  localparam int unsigned TAB_INDEX_W   = 12;

  typedef enum logic [TAB_SEL_W-1:0] {
    TAB_ROW   = 3'd0,
    TAB_CMAP  = 3'd1,
    TAB_GROUP = 3'd2,
    TAB_LAYER = 3'd3,
    TAB_MASK  = 3'd4,
    TAB_NOISE = 3'd5,
    TAB_COL   = 3'd6
  } tab_sel_e;

  // row table entry: two words per (group, position)
  localparam int unsigned ROW_CHECK_LSB = 0;   // word 0, 10 bits
  localparam int unsigned ROW_COL_LSB   = 16;  // 4 columns per word, 11 bits each
  localparam int unsigned ROW_COL_PITCH = 11;
  // check map: 4 entries per word, 16 bits each
  localparam int unsigned CMAP_POS_LSB   = 0;  // 5 bits
  localparam int unsigned CMAP_GROUP_LSB = 8;  // 6 bits
  // group table: one group per word
  localparam int unsigned GRP_ROWS_LSB  = 0;   // 6 bits
  localparam int unsigned GRP_SLOTS_LSB = 8;   // 3 bits
  // layer sequence: 4 entries per word, 16 bits each
  localparam int unsigned LAY_ROUND_LSB = 0;   // 4 bits
  localparam int unsigned LAY_GROUP_LSB = 8;   // 6 bits
  // column table: two words per data column, checks in ascending order
  localparam int unsigned COL_COUNT_LSB    = 0;   // word 0, 4 bits
  localparam int unsigned COL_COUNT_W      = 4;
  localparam int unsigned COL_CHECK_LSB    = 4;   // word 0, then word 1 from bit 0
  localparam int unsigned COL_CHECK_PITCH  = 10;
  localparam int unsigned COL_WORD0_CHECKS = 6;

  // internal table request, physical copy already resolved
  typedef struct packed {
    logic                   write;
    logic                   copy;
    logic                   typ;
    tab_sel_e               sel;
    logic [TAB_INDEX_W-1:0] index;
    logic [AXI_DATA_W-1:0]  wdata;
    logic [7:0]             wstrb;
  } tab_req_t;

  // ===========================================================================
  // Configuration latched at a swap
  // ===========================================================================
  typedef struct packed {
    logic [QUBIT_W-1:0]   n;
    logic [CHECK_W:0]     m_x;
    logic [CHECK_W:0]     m_z;
    logic [6:0]           k_x;
    logic [6:0]           k_z;
    logic [GROUP_W-1:0]   g_x;
    logic [GROUP_W-1:0]   g_z;
    logic [ROUND_W-1:0]   w;
    logic [ROUND_W-1:0]   c;
    logic                 sum_product;
    logic                 flooding;
    logic                 osd;
    logic [4:0]           alpha;         // sixteenths, 1 .. 16
    logic [2:0]           beta;          // eighths, 0 .. 7
    logic [ITER_W-1:0]    iter_cap;
    logic [RESTART_W-1:0] restarts;
    logic [3:0]           osc_window;
    logic [15:0]          latency_bound;
    logic [15:0]          backlog_step;
    logic [15:0]          iter_cycles;
    logic [15:0]          zero_cost;
    logic [15:0]          tail_cost;
  } dec_cfg_t;

  // ===========================================================================
  // Front-end item stream: ingest -> gkp_llr -> window
  // ===========================================================================
  typedef enum logic [2:0] {
    ITEM_BEAT   = 3'd0,  // eight samples of one round
    ITEM_OPEN   = 3'd1,  // a received round opens in slot
    ITEM_CLOSE  = 3'd2,  // the open round closes
    ITEM_ERASED = 3'd3,  // an erased round enters slot, closed
    ITEM_DRAIN  = 3'd4   // drain point, after every round before it
  } item_kind_e;

  typedef struct packed {
    item_kind_e          kind;
    logic [SLOT_W-1:0]   slot;
    logic                typ;
    logic [BEAT_W-1:0]   beat;
    logic                noise_copy;
    logic [TAG_W-1:0]    tag;
    logic [CYCLE_W-1:0]  stamp;
    logic [7:0]          erase;
  } item_head_t;

  typedef struct packed {
    item_head_t     head;
    logic [7:0][XW_W-1:0] x;
  } ing_item_t;

  typedef struct packed {
    item_head_t     head;
    logic [7:0][LLR_W-1:0] llr;
  } llr_item_t;


  // ===========================================================================
  // Engine: posterior words, lanes and slots
  // ===========================================================================
  localparam int unsigned RW_LATENCY      = 40;  // last read cycle to first write cycle of a layer
  localparam int unsigned RD_LATENCY      = 6;   // subset issue to rd_valid at tol_vnp
  localparam int unsigned VNP_RD_LATENCY  = 2;   // rd_valid to cnp_valid
  localparam int unsigned CNP_LATENCY_MAX = 30;  // last cnp_valid of a row to its result at the FIFO head
  localparam int unsigned VNP_WR_LATENCY  = 2;   // replay cycle to wr_valid
  localparam int unsigned BANK_W      = 6;
  localparam int unsigned BANKADR_W   = 9;      // 216 data + 216 measurement words
  localparam int unsigned RES_EDGES   = 2 * SLOTS_ROW_MAX;
  localparam logic [EPOCH_W-1:0] EPOCH_LOADED = 2'd2;

  typedef enum logic [1:0] {
    SRC_PRIOR = 2'd0,
    SRC_COPY0 = 2'd1,
    SRC_COPY1 = 2'd2,
    SRC_BEST  = 2'd3
  } state_src_e;

  typedef struct packed {
    logic               det;
    logic [EPOCH_W-1:0] epoch;
    logic               best;
    llr_t               copy1;
    llr_t               copy0;
    llr_t               prior;
  } post_word_t;

  typedef struct packed {
    logic                 valid;
    logic [BANK_W-1:0]    bank;
    logic [BANKADR_W-1:0] addr;
    logic [VAR_W-1:0]     variable;
  } lane_req_t;

  typedef struct packed {
    logic                 sweep;        // check-only sweep before post-processing
    logic [MSGADR_W-1:0]  msg_addr;     // slot number within the iteration
    logic [2:0]           slot;         // slot index within the row
    logic                 first_slot;   // first slot of the layer
    logic                 last_slot;    // last slot of the layer
    logic                 meas;         // measurement slot
    logic [ROUND_W-1:0]   round;
    logic [GROUP_W-1:0]   group;
    logic                 iter_last;    // layer is the last of its iteration
    logic [ITER_W-1:0]    iter;         // iteration number within the window
    logic [EPOCH_W-1:0]   epoch;        // epoch written by this iteration
    logic                 run_first;    // first iteration of a run, R_old = 0
    logic                 copy_best;    // copy best-state signs at first write
    state_src_e           best_src;     // where that state is held
  } slot_info_t;

  typedef struct packed {
    logic [7:0]           mag;          // |L_e| of the candidate, saturated
    logic [VAR_W-1:0]     variable;
    logic [BANK_W-1:0]    bank;
    logic [BANKADR_W-1:0] addr;
  } cand_t;

  // ===========================================================================
  // Iteration control
  // ===========================================================================
  // Restart settle: cycles from the last write of the run's last iteration,
  // as tol_iterctl sees it, to the first begin of the next run. It covers the
  // sequencer's idle margin, the prior fix in tol_msgmem and the restart of
  // the layer walk, and tol_iterctl asserts that no restart takes longer.
  localparam int unsigned RESTART_SETTLE = 26;

  // ===========================================================================
  // Post-processing
  // ===========================================================================
  // OSD_SETTLE is the part of L_osd = I + P + OSD_SETTLE + OSD_COST outside
  // the sweep and tol_osd: 2 cycles from the decision to the sweep's begin,
  // 9 from its last write to the end of the sweep at tol_osd (the
  // sequencer's idle margin) and 2 from the done of tol_osd to the done of
  // the window. OSD_COST bounds tol_osd from the end of the sweep to its
  // done by its steps, with the posterior port taking one word a cycle.
  function automatic int unsigned osd_cost(input int unsigned vars, input int unsigned checks);
    return 5 * vars + checks + 46;
  endfunction

  localparam int unsigned OSD_VARS       = 64;
  localparam int unsigned OSD_CHECKS     = 128;
  localparam int unsigned COL_CHECKS_MAX = 8;
  localparam int unsigned OSD_COST       = osd_cost(OSD_VARS, OSD_CHECKS);  // C_osd, 494
  localparam int unsigned OSD_SETTLE     = 13;   // S
  localparam int unsigned TAB_RD_LATENCY = 2;

  typedef enum logic [1:0] {
    OSD_FAIL_NONE         = 2'd0,
    OSD_FAIL_VARS         = 2'd1,
    OSD_FAIL_CHECKS       = 2'd2,
    OSD_FAIL_INCONSISTENT = 2'd3
  } osd_fail_e;

  typedef struct packed {
    logic      satisfied;
    logic      corrected;
    logic      failed;
    osd_fail_e reason;
  } osd_result_t;

  // index is q for data and j for measurement, pos is the row position of j
  typedef struct packed {
    logic               meas;
    logic [ROUND_W-1:0] round;
    logic [QUBIT_W-1:0] index;
    logic [POS_W-1:0]   pos;
  } osd_var_t;

  // ===========================================================================
  // Window load
  // ===========================================================================
  // A beat read from the ring takes LOAD_STAGES cycles to its FIFO, and the
  // FIFO holds every beat in flight plus two.
  localparam int unsigned LOAD_STAGES     = 3;
  localparam int unsigned LOAD_FIFO_DEPTH = LOAD_STAGES + 2;
  localparam int unsigned LOAD_LEVEL_W    = $clog2(LOAD_FIFO_DEPTH + 1);

  // ===========================================================================
  // Window ring and load port widths
  // ===========================================================================
  // A ring word is as wide as a load beat but never narrower than one input
  // beat of eight samples, and a ring slot holds the samples of one round.
  function automatic int unsigned ring_word_lanes(input int unsigned lanes);
    return (lanes > 8) ? lanes : 8;
  endfunction

  function automatic int unsigned ring_banks(input int unsigned lanes);
    return ring_word_lanes(lanes) / 8;
  endfunction

  function automatic int unsigned ring_slot_words(input int unsigned n_max, input int unsigned m_max,
                                                  input int unsigned lanes);
    return ((n_max + m_max + 7) / 8 + ring_banks(lanes) - 1) / ring_banks(lanes);
  endfunction

  function automatic int unsigned ring_word_w(input int unsigned n_max, input int unsigned m_max,
                                              input int unsigned lanes);
    return $clog2(ring_slot_words(n_max, m_max, lanes));
  endfunction

  function automatic int unsigned ring_row_w(input int unsigned n_max, input int unsigned m_max,
                                             input int unsigned lanes);
    return ring_slot_words(n_max, m_max, lanes) * ring_banks(lanes);
  endfunction

  function automatic int unsigned ring_offset_w(input int unsigned lanes);
    return (ring_word_lanes(lanes) > 1) ? $clog2(ring_word_lanes(lanes)) : 1;
  endfunction

  // load beats of one round's data or checks
  function automatic int unsigned load_beats(input int unsigned count, input int unsigned lanes);
    return (count + lanes - 1) / lanes;
  endfunction

  // index of a load beat of the checks
  function automatic int unsigned carry_w(input int unsigned m_max, input int unsigned lanes);
    return (load_beats(m_max, lanes) > 1) ? $clog2(load_beats(m_max, lanes)) : 1;
  endfunction

  // ===========================================================================
  // Window to commit
  // ===========================================================================
  typedef struct packed {
    logic [31:0]          window;
    logic [TAG_W-1:0]     first_tag;
    logic [ROUND_W-1:0]   committed;
    logic [ROUND_W-1:0]   length;
    logic                 final_window;
    logic [ROUND_W-1:0]   erased;
    logic [CYCLE_W-1:0]   start_stamp;   // latency is measured from here
    logic [ITER_W-1:0]    iter_x;
    logic [ITER_W-1:0]    iter_z;
    logic [RESTART_W-1:0] restart_x;
    logic [RESTART_W-1:0] restart_z;
    logic                 conv_x;
    logic                 conv_z;
    logic                 budget_x;
    logic                 budget_z;
    osd_result_t          osd_x;
    osd_result_t          osd_z;
  } commit_hdr_t;

  typedef struct packed {
    logic                 typ;
    logic                 meas;          // boundary flips, else data decisions
    logic [ROUND_W-1:0]   round;
    logic [4:0]           index;         // 64-bit word within the round
    logic [63:0]          bits;
  } commit_word_t;

  // ===========================================================================
  // Ring slots, modulo RING_ROUNDS
  // ===========================================================================
  // Every operand is a slot below RING_ROUNDS and every step is at most
  // RING_ROUNDS, so one conditional subtract wraps the sum.
  function automatic logic [SLOT_W-1:0] slot_add(input logic [SLOT_W-1:0] slot,
                                                 input logic [SLOT_W-1:0] step);
    logic [SLOT_W:0] sum;
    sum = (SLOT_W + 1)'(slot) + (SLOT_W + 1)'(step);
    return (32'(sum) >= RING_ROUNDS) ? SLOT_W'(32'(sum) - RING_ROUNDS) : SLOT_W'(sum);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_next(input logic [SLOT_W-1:0] slot);
    return (32'(slot) == RING_ROUNDS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_distance(input logic [SLOT_W-1:0] to,
                                                      input logic [SLOT_W-1:0] from);
    return (to >= from) ? to - from : SLOT_W'(32'(to) + RING_ROUNDS - 32'(from));
  endfunction

  // slots at or above first
  function automatic logic [RING_ROUNDS-1:0] slot_from(input logic [SLOT_W-1:0] first);
    logic [RING_ROUNDS-1:0] mask;
    for (int unsigned slot = 0; slot < RING_ROUNDS; slot++) begin
      mask[slot] = (slot >= 32'(first));
    end
    return mask;
  endfunction

  // slots from first up to but not including last, wrapping
  function automatic logic [RING_ROUNDS-1:0] slot_span(input logic [SLOT_W-1:0] first,
                                                       input logic [SLOT_W-1:0] last);
    if (last >= first) begin
      return slot_from(first) & ~slot_from(last);
    end
    return slot_from(first) | ~slot_from(last);
  endfunction

  // ===========================================================================
  // Saturation helpers
  // ===========================================================================
  function automatic llr_t sat_llr(input int value);
    if (value > LLR_MAX) begin
      return llr_t'(LLR_MAX);
    end else if (value < -LLR_MAX) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(value);
  endfunction

  function automatic msg_t sat_msg(input int value);
    if (value > MSG_MAX) begin
      return msg_t'(MSG_MAX);
    end else if (value < -MSG_MAX) begin
      return msg_t'(-MSG_MAX);
    end
    return msg_t'(value);
  endfunction

endpackage

// =============================================================================
// tol_gkp_llr.sv : eight-lane GKP LLR pipeline with noise table
// =============================================================================

module tol_gkp_llr #(
    parameter int unsigned SAMPLES_MAX = tol_pkg::SAMPLES_MAX
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_run,
    input  logic                                         i_item_valid,
    input  tol_pkg::ing_item_t                           i_item,
    output logic                                         o_item_valid,
    output tol_pkg::llr_item_t                           o_item,
    input  logic                                         i_tab_valid,
    input  tol_pkg::tab_req_t                            i_tab,
    output logic                                         o_tab_ready,
    output logic                                         o_tab_rvalid,
    output logic               [tol_pkg::AXI_DATA_W-1:0] o_tab_rdata,
    output logic               [                    2:0] o_clamp_inc
);

  // ===========================================================================
  // Sizes and formats
  // ===========================================================================
  localparam int unsigned LANES = 8;
  localparam int unsigned ENTRIES = 4;  // noise entries per table word
  localparam int unsigned HALVES = LANES / ENTRIES;
  localparam int unsigned GROUPS = 4;  // type x copy
  localparam int unsigned BEATS = (SAMPLES_MAX + LANES - 1) / LANES;
  localparam int unsigned WORDS = (SAMPLES_MAX + ENTRIES - 1) / ENTRIES;
  localparam int unsigned ADDR_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned ENTRY_W = tol_pkg::NOISE_W;
  localparam int unsigned WORD_W = ENTRIES * ENTRY_W;
  localparam int unsigned LSE_LATENCY = 3;  // tol_lse, checked in tol_gkp_llr_lane
  localparam int unsigned LLR_LATENCY = 8 + 2 * LSE_LATENCY;
  localparam int unsigned DELAY_MAX = 2;  // items held back for host reads
  localparam int unsigned DELAY_W = $clog2(DELAY_MAX + 1);
  localparam int unsigned READ_WAIT = BEATS;  // wait that reserves a read slot
  localparam int unsigned WAIT_W = $clog2(READ_WAIT + 1);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_READ,
    WRITE_COMMIT
  } write_state_e;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (BEATS > (1 << tol_pkg::BEAT_W) || WORDS > (1 << tol_pkg::TAB_INDEX_W) || BEATS < 2)
  begin : g_bad_samples
    $fatal(1, "tol_gkp_llr: SAMPLES_MAX %0d out of range", SAMPLES_MAX);
  end

  // ===========================================================================
  // Item delay
  // ===========================================================================
  // Tap k holds the input of k cycles ago, and delay_r is the tap that feeds
  // the pipeline. A reserved read slot holds the item back one tap, and a tap
  // without an item lets the delay fall by one.
  logic               [DELAY_MAX:1] tap_valid_r;
  tol_pkg::ing_item_t [DELAY_MAX:1] tap_item_r;
  logic               [DELAY_MAX:0] tap_valid;
  tol_pkg::ing_item_t [DELAY_MAX:0] tap_item;
  logic               [DELAY_W-1:0] delay_r;
  logic               [DELAY_W-1:0] delay_nxt;
  logic               [DELAY_W-1:0] select;
  logic                             candidate_valid;
  tol_pkg::ing_item_t               candidate;
  logic                             reserve;
  logic                             feed_valid;

  assign tap_valid       = {tap_valid_r, i_item_valid};
  assign tap_item        = {tap_item_r, i_item};

  assign select          = (delay_r != '0 && !tap_valid[delay_r]) ? delay_r - 1'b1 : delay_r;
  assign candidate_valid = tap_valid[select];
  assign candidate       = tap_item[select];
  assign feed_valid      = candidate_valid && !reserve;
  assign delay_nxt       = select + DELAY_W'(reserve);

  // The delay clears when the stream stops, so no item of an old stream
  // arrives later than LLR_LATENCY + 1 cycles after i_run falls.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      tap_valid_r <= '0;
      delay_r     <= '0;
    end else begin
      tap_valid_r <= tap_valid[DELAY_MAX-1:0];
      delay_r     <= delay_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tap_item_r <= tap_item[DELAY_MAX-1:0];
  end

  // ===========================================================================
  // Item pipeline
  // ===========================================================================
  logic                [LLR_LATENCY:1] valid_r;
  tol_pkg::item_head_t [LLR_LATENCY:1] head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LLR_LATENCY-1:1], feed_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    head_r[1] <= candidate.head;
    for (int unsigned stage = 2; stage <= LLR_LATENCY; stage++) begin
      head_r[stage] <= head_r[stage-1];
    end
  end

  // ===========================================================================
  // Host request decode
  // ===========================================================================
  logic         [       1:0] request_group;
  logic                      request_half;
  logic         [ADDR_W-1:0] request_addr;
  logic                      request_full;
  logic                      beat_read;
  logic         [       1:0] beat_group;
  logic         [ADDR_W-1:0] beat_addr;
  logic                      port_free;
  write_state_e              write_state_r;
  write_state_e              write_state_nxt;
  logic                      tab_ready;
  logic                      host_read;
  logic                      host_write;
  logic                      rmw_start;

  assign request_group = {i_tab.typ, i_tab.copy};
  assign request_half  = i_tab.index[0];
  assign request_addr  = i_tab.index[ADDR_W:1];
  assign request_full  = &i_tab.wstrb;

  assign beat_read     = valid_r[1] && (head_r[1].kind == tol_pkg::ITEM_BEAT);
  assign beat_group    = {head_r[1].typ, head_r[1].noise_copy};
  assign beat_addr     = head_r[1].beat[ADDR_W-1:0];

  // Beats own the read ports. A host read of the group a beat reads in the
  // same cycle waits, so beat timing never depends on the host.
  assign port_free     = !(beat_read && (beat_group == request_group));

  always_comb begin
    tab_ready       = 1'b0;
    rmw_start       = 1'b0;
    write_state_nxt = write_state_r;
    case (write_state_r)
      WRITE_IDLE: begin
        if (!i_tab.write) begin
          tab_ready = port_free;
        end else if (request_full) begin
          tab_ready = 1'b1;
        end else if (i_tab_valid && port_free) begin
          rmw_start       = 1'b1;
          write_state_nxt = WRITE_READ;
        end
      end
      WRITE_READ: begin
        write_state_nxt = WRITE_COMMIT;
      end
      WRITE_COMMIT: begin
        tab_ready       = 1'b1;
        write_state_nxt = WRITE_IDLE;
      end
      default: begin
        write_state_nxt = WRITE_IDLE;
      end
    endcase
  end

  assign o_tab_ready = tab_ready && i_rst_n;
  assign host_read   = (i_tab_valid && o_tab_ready && !i_tab.write) || rmw_start;
  assign host_write  = i_tab_valid && o_tab_ready && i_tab.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_state_r <= WRITE_IDLE;
    end else begin
      write_state_r <= write_state_nxt;
    end
  end

  // ===========================================================================
  // Read slot reservation
  // ===========================================================================
  // A request that needs the read port of a group that beats read back to
  // back takes the cycle after its READ_WAIT-th blocked cycle. The beat due in
  // that cycle is held for one cycle, unless the delay is already DELAY_MAX.
  logic              blocked;
  logic [WAIT_W-1:0] wait_r;

  assign blocked = i_tab_valid && (write_state_r == WRITE_IDLE) && !(i_tab.write && request_full)
      && !port_free;
  assign reserve = i_run && blocked && (32'(wait_r) + 1 >= READ_WAIT) && candidate_valid
      && (candidate.head.kind == tol_pkg::ITEM_BEAT)
      && ({candidate.head.typ, candidate.head.noise_copy} == request_group)
      && (32'(select) < DELAY_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !blocked) begin
      wait_r <= '0;
    end else if (32'(wait_r) < READ_WAIT) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // ===========================================================================
  // Noise table storage
  // ===========================================================================
  // One RAM per type, copy and half beat, so a table word is one RAM word and
  // a beat reads the two halves of its group at the same address.
  logic [WORD_W-1:0] ram_rd_data[GROUPS][HALVES];
  logic [WORD_W-1:0] write_data;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      logic beat_hit;
      logic host_hit;

      assign beat_hit = beat_read && (beat_group == 2'(group));
      assign host_hit = (request_group == 2'(group)) && (request_half == 1'(half));

      tol_ram_1r1w #(
          .DEPTH(BEATS),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (beat_hit || (host_read && host_hit)),
          .i_rd_addr(beat_hit ? beat_addr : request_addr),
          .o_rd_data(ram_rd_data[group][half]),
          .i_wr_en  (host_write && host_hit),
          .i_wr_addr(request_addr),
          .i_wr_data(write_data)
      );
    end
  end

  // ===========================================================================
  // Host writes, clamp and merge
  // ===========================================================================
  function automatic logic [ENTRY_W-1:0] clamp_entry(input logic [ENTRY_W-1:0] value);
    if (value < ENTRY_W'(tol_pkg::NOISE_C_MIN)) begin
      return ENTRY_W'(tol_pkg::NOISE_C_MIN);
    end else if (value > ENTRY_W'(tol_pkg::NOISE_C_MAX)) begin
      return ENTRY_W'(tol_pkg::NOISE_C_MAX);
    end
    return value;
  endfunction

  logic [WORD_W-1:0] full_data;
  logic [       2:0] full_clamps;
  logic [WORD_W-1:0] stored_word;
  logic [WORD_W-1:0] merge_data;
  logic [       2:0] merge_clamps;
  logic [WORD_W-1:0] merge_r;
  logic [       2:0] merge_clamps_r;

  assign stored_word = ram_rd_data[request_group][request_half];

  always_comb begin
    full_clamps  = '0;
    merge_clamps = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic [ENTRY_W-1:0] value;
      logic [        1:0] strobe;

      value = i_tab.wdata[entry*ENTRY_W+:ENTRY_W];
      full_data[entry*ENTRY_W+:ENTRY_W] = clamp_entry(value);
      full_clamps += 3'(clamp_entry(value) != value);

      // A half-strobed entry is clamped as merged, which can rewrite its
      // unstrobed byte. The stored entry must stay inside the noise range.
      strobe = i_tab.wstrb[entry*2+:2];
      value  = stored_word[entry*ENTRY_W+:ENTRY_W];
      for (int unsigned byte_index = 0; byte_index < 2; byte_index++) begin
        if (strobe[byte_index]) begin
          value[byte_index*8+:8] = i_tab.wdata[entry*ENTRY_W+byte_index*8+:8];
        end
      end
      merge_data[entry*ENTRY_W+:ENTRY_W] = (strobe == '0) ? value : clamp_entry(value);
      merge_clamps += 3'((strobe != '0) && (clamp_entry(value) != value));
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_state_r == WRITE_READ) begin
      merge_r        <= merge_data;
      merge_clamps_r <= merge_clamps;
    end
  end

  assign write_data = (write_state_r == WRITE_COMMIT) ? merge_r : full_data;

  always_comb begin
    o_clamp_inc = '0;
    if (host_write) begin
      o_clamp_inc = (write_state_r == WRITE_COMMIT) ? merge_clamps_r : full_clamps;
    end
  end

  // ===========================================================================
  // Host read responses
  // ===========================================================================
  logic              read_wait_r;
  logic [       1:0] read_group_r;
  logic              read_half_r;
  logic              rvalid_r;
  logic [WORD_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r <= 1'b0;
      rvalid_r    <= 1'b0;
    end else begin
      read_wait_r <= host_read && !i_tab.write;
      rvalid_r    <= read_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_group_r <= request_group;
    read_half_r  <= request_half;
    if (read_wait_r) begin
      rdata_r <= ram_rd_data[read_group_r][read_half_r];
    end
  end

  assign o_tab_rvalid = rvalid_r;
  assign o_tab_rdata  = rdata_r;

  // ===========================================================================
  // Lanes
  // ===========================================================================
  // A lane reads its noise entry from the group of the beat in stage 2, and
  // a lane of an item other than a beat is erased.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned HALF = lane / ENTRIES;
    localparam int unsigned ENTRY = lane % ENTRIES;

    logic          [ENTRY_W-1:0] noise;
    logic                        erase;
    tol_pkg::llr_t               llr;

    assign noise = ram_rd_data[{head_r[2].typ, head_r[2].noise_copy}][HALF][ENTRY*ENTRY_W+:ENTRY_W];
    assign erase = (head_r[13].kind != tol_pkg::ITEM_BEAT) || head_r[13].erase[lane];

    tol_gkp_llr_lane u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_x           (candidate.x[lane]),
        .i_noise       (noise),
        .i_energy_valid(valid_r[6]),
        .i_pair_valid  (valid_r[6+LSE_LATENCY]),
        .i_erase       (erase),
        .o_llr         (llr)
    );

    assign o_item.llr[lane] = llr;
  end

  assign o_item_valid = valid_r[LLR_LATENCY];
  assign o_item.head  = head_r[LLR_LATENCY];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_item_latency;
    @(posedge i_clk) disable iff (!i_rst_n) feed_valid |-> ##LLR_LATENCY o_item_valid;
  endproperty
  property p_item_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !feed_valid |-> ##LLR_LATENCY !o_item_valid;
  endproperty
  // The head history is one 74-bit value per stage, cheap in simulation.
  // verilator lint_off TICKCOUNT
  property p_head_through;
    @(posedge i_clk) disable iff (!i_rst_n) feed_valid |-> ##LLR_LATENCY(o_item.head == $past(
        candidate.head, LLR_LATENCY
    ));
  endproperty
  // verilator lint_on TICKCOUNT
  property p_beat_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && (i_item.head.kind == tol_pkg::ITEM_BEAT) |-> (32'(i_item.head.beat) < BEATS);
  endproperty
  property p_tab_select;
    @(posedge i_clk) disable iff (!i_rst_n) i_tab_valid |-> (i_tab.sel == tol_pkg::TAB_NOISE);
  endproperty
  property p_tab_index;
    @(posedge i_clk) disable iff (!i_rst_n) i_tab_valid |-> (32'(i_tab.index) < WORDS);
  endproperty
  property p_tab_hold;
    @(posedge i_clk) disable iff (!i_rst_n) i_tab_valid && !o_tab_ready |=> i_tab_valid && $stable(
        i_tab
    );
  endproperty
  property p_read_response;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tab_valid && o_tab_ready && !i_tab.write |-> ##2 o_tab_rvalid;
  endproperty
  property p_read_only_response;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_tab_valid && o_tab_ready && !i_tab.write) |-> ##2 !o_tab_rvalid;
  endproperty
  property p_clamp_on_write;
    @(posedge i_clk) disable iff (!i_rst_n) (o_clamp_inc != '0) |-> host_write;
  endproperty
  property p_clamp_count;
    @(posedge i_clk) disable iff (!i_rst_n) o_clamp_inc <= 3'(ENTRIES);
  endproperty
  property p_rmw_sequence;
    @(posedge i_clk) disable iff (!i_rst_n)
      (write_state_r == WRITE_READ) |=> (write_state_r == WRITE_COMMIT);
  endproperty
  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n) !(beat_read && host_read && !port_free);
  endproperty
  property p_write_not_beat;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(host_write && beat_read && (beat_group == request_group) && (beat_addr == request_addr));
  endproperty
  property p_delay_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(delay_r) <= DELAY_MAX;
  endproperty
  property p_tap_fed;
    @(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (32'(delay_r) == DELAY_MAX) && tap_valid[DELAY_MAX] |-> feed_valid;
  endproperty
  property p_delay_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !i_run |=> (delay_r == '0);
  endproperty
  property p_reserve_frees;
    @(posedge i_clk) disable iff (!i_rst_n) reserve |=> port_free;
  endproperty
  property p_read_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_run && blocked && (32'(wait_r) + 1 >= READ_WAIT) && (32'(select) < DELAY_MAX) |=> !blocked;
  endproperty
  a_delay_range :
  assert property (p_delay_range);
  a_tap_fed :
  assert property (p_tap_fed);
  a_delay_idle :
  assert property (p_delay_idle);
  a_reserve_frees :
  assert property (p_reserve_frees);
  a_read_wait :
  assert property (p_read_wait);
  a_item_latency :
  assert property (p_item_latency);
  a_item_idle :
  assert property (p_item_idle);
  a_head_through :
  assert property (p_head_through);
  a_beat_index :
  assert property (p_beat_index);
  a_tab_select :
  assert property (p_tab_select);
  a_tab_index :
  assert property (p_tab_index);
  a_tab_hold :
  assert property (p_tab_hold);
  a_read_response :
  assert property (p_read_response);
  a_read_only_response :
  assert property (p_read_only_response);
  a_clamp_on_write :
  assert property (p_clamp_on_write);
  a_clamp_count :
  assert property (p_clamp_count);
  a_rmw_sequence :
  assert property (p_rmw_sequence);
  a_one_reader :
  assert property (p_one_reader);
  a_write_not_beat :
  assert property (p_write_not_beat);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    property p_noise_range;
      @(posedge i_clk) disable iff (!i_rst_n)
        valid_r[2] && (head_r[2].kind == tol_pkg::ITEM_BEAT) && !head_r[2].erase[lane]
        |-> (g_lane[lane].noise >= ENTRY_W'(tol_pkg::NOISE_C_MIN))
          && (g_lane[lane].noise <= ENTRY_W'(tol_pkg::NOISE_C_MAX));
    endproperty
    property p_llr_range;
      @(posedge i_clk) disable iff (!i_rst_n)
        o_item_valid |-> (o_item.llr[lane] != {1'b1, (tol_pkg::LLR_W - 1)'(0)});
    endproperty
    property p_llr_zero;
      @(posedge i_clk) disable iff (!i_rst_n)
        o_item_valid && ((o_item.head.kind != tol_pkg::ITEM_BEAT) || o_item.head.erase[lane])
        |-> (o_item.llr[lane] == '0);
    endproperty
    a_noise_range :
    assert property (p_noise_range);
    a_llr_range :
    assert property (p_llr_range);
    a_llr_zero :
    assert property (p_llr_zero);
  end
`endif

endmodule

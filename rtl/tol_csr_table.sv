// =============================================================================
// tol_csr_table.sv : AXI4 table port, table bus and shadow CRC
// =============================================================================

module tol_csr_table #(
    parameter int unsigned N_MAX      = tol_pkg::N_MAX,
    parameter int unsigned M_MAX      = tol_pkg::M_MAX,
    parameter int unsigned W_MAX      = tol_pkg::W_MAX,
    parameter int unsigned G_MAX      = tol_pkg::G_MAX,
    parameter int unsigned K_MAX      = tol_pkg::K_MAX,
    parameter int unsigned NCP        = tol_pkg::NCP,
    parameter int unsigned TAB_OWNERS = 4
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic              [  tol_pkg::AXI_ID_W-1:0]                          i_axi_awid,
    input  logic              [tol_pkg::AXI_ADDR_W-1:0]                          i_axi_awaddr,
    input  logic              [                    7:0]                          i_axi_awlen,
    input  logic              [                    2:0]                          i_axi_awsize,
    input  logic              [                    1:0]                          i_axi_awburst,
    input  logic                                                                 i_axi_awvalid,
    output logic                                                                 o_axi_awready,
    input  logic              [tol_pkg::AXI_DATA_W-1:0]                          i_axi_wdata,
    input  logic              [                    7:0]                          i_axi_wstrb,
    input  logic                                                                 i_axi_wlast,
    input  logic                                                                 i_axi_wvalid,
    output logic                                                                 o_axi_wready,
    output logic              [  tol_pkg::AXI_ID_W-1:0]                          o_axi_bid,
    output logic              [                    1:0]                          o_axi_bresp,
    output logic                                                                 o_axi_bvalid,
    input  logic                                                                 i_axi_bready,
    input  logic              [  tol_pkg::AXI_ID_W-1:0]                          i_axi_arid,
    input  logic              [tol_pkg::AXI_ADDR_W-1:0]                          i_axi_araddr,
    input  logic              [                    7:0]                          i_axi_arlen,
    input  logic              [                    2:0]                          i_axi_arsize,
    input  logic              [                    1:0]                          i_axi_arburst,
    input  logic                                                                 i_axi_arvalid,
    output logic                                                                 o_axi_arready,
    output logic              [  tol_pkg::AXI_ID_W-1:0]                          o_axi_rid,
    output logic              [tol_pkg::AXI_DATA_W-1:0]                          o_axi_rdata,
    output logic              [                    1:0]                          o_axi_rresp,
    output logic                                                                 o_axi_rlast,
    output logic                                                                 o_axi_rvalid,
    input  logic                                                                 i_axi_rready,
    input  logic                                                                 i_active_copy,
    input  logic                                                                 i_shadow_lock,
    input  logic                                                                 i_crc_clear,
    output logic              [                   31:0]                          o_crc,
    output logic                                                                 o_write_idle,
    output logic                                                                 o_write_fault,
    output tol_pkg::tab_req_t                                                    o_tab,
    output logic              [         TAB_OWNERS-1:0]                          o_tab_valid,
    input  logic              [         TAB_OWNERS-1:0]                          i_tab_ready,
    input  logic              [         TAB_OWNERS-1:0]                          i_tab_rvalid,
    input  logic              [         TAB_OWNERS-1:0][tol_pkg::AXI_DATA_W-1:0] i_tab_rdata
);

  import tol_pkg::*;

  // ===========================================================================
  // Table sizes and owners
  // ===========================================================================
  localparam int unsigned ROW_WORDS = 2 * G_MAX * NCP;
  localparam int unsigned CMAP_WORDS = (M_MAX + 3) / 4;
  localparam int unsigned GROUP_WORDS = G_MAX;
  localparam int unsigned LAYER_WORDS = (G_MAX * W_MAX + 3) / 4;
  localparam int unsigned MASK_WORDS = K_MAX * ((N_MAX + 63) / 64);
  localparam int unsigned NOISE_WORDS = (N_MAX + M_MAX + 3) / 4;
  localparam int unsigned COL_WORDS = 2 * N_MAX;

  localparam int unsigned OWNER_W = 2;
  localparam logic [OWNER_W-1:0] OWNER_NOISE = 2'd0;
  localparam logic [OWNER_W-1:0] OWNER_X = 2'd1;
  localparam logic [OWNER_W-1:0] OWNER_Z = 2'd2;
  localparam logic [OWNER_W-1:0] OWNER_MASK = 2'd3;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_64 = 3'd3;
  localparam logic [AXI_ADDR_W-1:0] BEAT_BYTES = AXI_ADDR_W'(8);

  localparam int unsigned WFIFO_DEPTH = 2;
  localparam int unsigned RFIFO_DEPTH = 4;
  localparam int unsigned RLEVEL_W = $clog2(RFIFO_DEPTH + 1);
  localparam int unsigned WLEVEL_W = $clog2(WFIFO_DEPTH + 1);

  typedef struct packed {
    logic               ok;
    logic [OWNER_W-1:0] owner;
    tab_req_t           req;
  } wr_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
  } rd_entry_t;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_DATA,
    WR_DRAIN,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_ISSUE,
    RD_WAIT
  } rd_state_e;

  function automatic logic table_mapped(input logic [TAB_SEL_W-1:0] sel,
                                        input logic [TAB_INDEX_W-1:0] index);
    case (tab_sel_e'(sel))
      TAB_ROW:   return 32'(index) < ROW_WORDS;
      TAB_CMAP:  return 32'(index) < CMAP_WORDS;
      TAB_GROUP: return 32'(index) < GROUP_WORDS;
      TAB_LAYER: return 32'(index) < LAYER_WORDS;
      TAB_MASK:  return 32'(index) < MASK_WORDS;
      TAB_NOISE: return 32'(index) < NOISE_WORDS;
      TAB_COL:   return 32'(index) < COL_WORDS;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic logic [OWNER_W-1:0] table_owner(input logic [TAB_SEL_W-1:0] sel,
                                                     input logic typ);
    case (tab_sel_e'(sel))
      TAB_ROW, TAB_CMAP, TAB_GROUP, TAB_LAYER, TAB_COL: return typ ? OWNER_Z : OWNER_X;
      TAB_MASK: return OWNER_MASK;
      TAB_NOISE: return OWNER_NOISE;
      default: return OWNER_NOISE;
    endcase
  endfunction

  function automatic tab_req_t table_request(
      input logic write, input logic copy, input logic [AXI_ADDR_W-1:0] addr,
      input logic [AXI_DATA_W-1:0] data, input logic [7:0] strb);
    tab_req_t req;
    req.write = write;
    req.copy  = copy;
    req.typ   = addr[TAB_TYPE_BIT];
    req.sel   = tab_sel_e'(addr[TAB_SEL_LSB+:TAB_SEL_W]);
    req.index = addr[TAB_INDEX_LSB+:TAB_INDEX_W];
    req.wdata = data;
    req.wstrb = strb;
    return req;
  endfunction

  function automatic logic burst_ok(input logic [2:0] offset, input logic [2:0] size,
                                    input logic [1:0] burst);
    return (burst == BURST_INCR) && (size == SIZE_64) && (offset == 3'd0);
  endfunction

  // ===========================================================================
  // Write burst
  // ===========================================================================
  wr_state_e                   wr_state_r;
  wr_state_e                   wr_state_nxt;
  logic      [   AXI_ID_W-1:0] wr_id_r;
  logic      [ AXI_ADDR_W-1:0] wr_addr_r;
  logic      [            7:0] wr_left_r;
  logic                        wr_burst_ok_r;
  logic      [            1:0] wr_resp_r;
  logic                        aw_fire;
  logic                        w_fire;
  logic      [  TAB_SEL_W-1:0] wr_sel;
  logic      [TAB_INDEX_W-1:0] wr_index;
  logic      [            1:0] beat_resp;
  logic      [ AXI_DATA_W-1:0] beat_data;
  wr_entry_t                   wr_push_entry;
  logic                        wfifo_ready;
  logic                        wfifo_valid;
  logic                        wfifo_pop;
  wr_entry_t                   wfifo_head;
  logic      [   WLEVEL_W-1:0] wfifo_level;

  assign o_axi_awready = i_rst_n && (wr_state_r == WR_IDLE);
  assign o_axi_wready  = i_rst_n && (wr_state_r == WR_DATA) && wfifo_ready;
  assign aw_fire       = i_axi_awvalid && o_axi_awready;
  assign wr_sel        = wr_addr_r[TAB_SEL_LSB+:TAB_SEL_W];
  assign wr_index      = wr_addr_r[TAB_INDEX_LSB+:TAB_INDEX_W];
  assign w_fire        = i_axi_wvalid && o_axi_wready;

  always_comb begin
    if (!wr_burst_ok_r) begin
      beat_resp = RESP_SLVERR;
    end else if (!table_mapped(wr_sel, wr_index)) begin
      beat_resp = RESP_DECERR;
    end else if (wr_addr_r[TAB_COPY_BIT] || i_shadow_lock) begin
      beat_resp = RESP_SLVERR;
    end else begin
      beat_resp = RESP_OKAY;
    end
  end

  // unstrobed bytes are zero for the CRC as well as for the owner
  always_comb begin
    for (int unsigned lane = 0; lane < 8; lane++) begin
      beat_data[8*lane+:8] = i_axi_wstrb[lane] ? i_axi_wdata[8*lane+:8] : 8'd0;
    end
  end

  always_comb begin
    wr_push_entry.ok    = (beat_resp == RESP_OKAY);
    wr_push_entry.owner = table_owner(wr_sel, wr_addr_r[TAB_TYPE_BIT]);
    wr_push_entry.req   = table_request(1'b1, !i_active_copy, wr_addr_r, beat_data, i_axi_wstrb);
  end

  always_comb begin
    wr_state_nxt = wr_state_r;
    case (wr_state_r)
      WR_IDLE: begin
        if (aw_fire) begin
          wr_state_nxt = WR_DATA;
        end
      end
      WR_DATA: begin
        if (w_fire && (wr_left_r == 8'd0)) begin
          wr_state_nxt = WR_DRAIN;
        end
      end
      WR_DRAIN: begin
        if (wfifo_level == '0) begin
          wr_state_nxt = WR_RESP;
        end
      end
      WR_RESP: begin
        if (i_axi_bready) begin
          wr_state_nxt = WR_IDLE;
        end
      end
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
    end else begin
      wr_state_r <= wr_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_id_r       <= '0;
      wr_addr_r     <= '0;
      wr_left_r     <= '0;
      wr_burst_ok_r <= 1'b0;
      wr_resp_r     <= RESP_OKAY;
    end else if (aw_fire) begin
      wr_id_r       <= i_axi_awid;
      wr_addr_r     <= i_axi_awaddr;
      wr_left_r     <= i_axi_awlen;
      wr_burst_ok_r <= burst_ok(i_axi_awaddr[2:0], i_axi_awsize, i_axi_awburst);
      wr_resp_r     <= RESP_OKAY;
    end else if (w_fire) begin
      wr_addr_r <= wr_addr_r + BEAT_BYTES;
      wr_left_r <= wr_left_r - 8'd1;
      if (beat_resp > wr_resp_r) begin
        wr_resp_r <= beat_resp;
      end
    end
  end

  assign o_axi_bvalid  = i_rst_n && (wr_state_r == WR_RESP);
  assign o_axi_bid     = wr_id_r;
  assign o_axi_bresp   = wr_resp_r;
  assign o_write_fault = w_fire && (beat_resp != RESP_OKAY);

  tol_fifo #(
      .DEPTH(WFIFO_DEPTH),
      .WIDTH($bits(wr_entry_t))
  ) u_write_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(w_fire),
      .o_ready(wfifo_ready),
      .i_data (wr_push_entry),
      .o_valid(wfifo_valid),
      .i_ready(wfifo_pop),
      .o_data (wfifo_head),
      .o_level(wfifo_level)
  );

  assign o_write_idle = (wfifo_level == '0);

  // ===========================================================================
  // Shadow CRC
  // ===========================================================================
  tol_crc32 #(
      .BYTES(12)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_crc_clear),
      .i_valid(w_fire && wr_push_entry.ok),
      .i_data ({beat_data, {(32 - AXI_ADDR_W) {1'b0}}, wr_addr_r}),
      .o_crc  (o_crc)
  );

  // ===========================================================================
  // Read burst
  // ===========================================================================
  // Reads go to one owner at a time. A beat for another owner, or a beat
  // answered locally, waits until every outstanding read has returned, so the
  // answers reach the FIFO in order. Owners cannot be stalled, so a read is
  // issued only with a free FIFO place for its answer.
  rd_state_e                   rd_state_r;
  rd_state_e                   rd_state_nxt;
  logic      [   AXI_ID_W-1:0] rd_id_r;
  logic      [ AXI_ADDR_W-1:0] rd_addr_r;
  logic      [            7:0] rd_left_r;
  logic      [            7:0] rd_out_left_r;
  logic                        rd_burst_ok_r;
  logic      [   RLEVEL_W-1:0] rd_outstanding_r;
  logic      [    OWNER_W-1:0] rd_owner_r;
  logic                        ar_fire;
  logic                        r_fire;
  logic      [  TAB_SEL_W-1:0] rd_sel;
  logic      [TAB_INDEX_W-1:0] rd_index;
  logic                        rd_local;
  logic      [    OWNER_W-1:0] rd_target;
  logic                        rd_credit;
  logic                        rd_local_go;
  logic                        rd_request;
  logic                        rd_fire;
  logic                        rd_issue;
  logic                        rd_answer;
  logic                        rfifo_push;
  rd_entry_t                   rfifo_entry;
  logic                        rfifo_valid;
  rd_entry_t                   rfifo_head;
  logic      [   RLEVEL_W-1:0] rfifo_level;
  logic                        rfifo_ready;

  assign o_axi_arready = i_rst_n && (rd_state_r == RD_IDLE);
  assign ar_fire = i_axi_arvalid && o_axi_arready;
  assign rd_sel = rd_addr_r[TAB_SEL_LSB+:TAB_SEL_W];
  assign rd_index = rd_addr_r[TAB_INDEX_LSB+:TAB_INDEX_W];
  assign rd_local = !rd_burst_ok_r || !table_mapped(rd_sel, rd_index);
  assign rd_target = table_owner(rd_sel, rd_addr_r[TAB_TYPE_BIT]);
  assign rd_credit = (32'(rd_outstanding_r) + 32'(rfifo_level)) < RFIFO_DEPTH;
  assign rd_local_go   = (rd_state_r == RD_ISSUE) && rd_local && (rd_outstanding_r == '0)
      && rd_credit;
  assign rd_request = (rd_state_r == RD_ISSUE) && !rd_local && rd_credit
      && ((rd_outstanding_r == '0) || (rd_owner_r == rd_target));
  assign rd_issue = rd_local_go || rd_fire;
  assign rd_answer = i_tab_rvalid[rd_owner_r] && (rd_outstanding_r != '0);

  always_comb begin
    rd_state_nxt = rd_state_r;
    case (rd_state_r)
      RD_IDLE: begin
        if (ar_fire) begin
          rd_state_nxt = RD_ISSUE;
        end
      end
      RD_ISSUE: begin
        if (rd_issue && (rd_left_r == 8'd0)) begin
          rd_state_nxt = RD_WAIT;
        end
      end
      RD_WAIT: begin
        if (r_fire && (rd_out_left_r == 8'd0)) begin
          rd_state_nxt = RD_IDLE;
        end
      end
      default: rd_state_nxt = RD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r <= RD_IDLE;
    end else begin
      rd_state_r <= rd_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_id_r       <= '0;
      rd_addr_r     <= '0;
      rd_left_r     <= '0;
      rd_burst_ok_r <= 1'b0;
    end else if (ar_fire) begin
      rd_id_r       <= i_axi_arid;
      rd_addr_r     <= i_axi_araddr;
      rd_left_r     <= i_axi_arlen;
      rd_burst_ok_r <= burst_ok(i_axi_araddr[2:0], i_axi_arsize, i_axi_arburst);
    end else if (rd_issue) begin
      rd_addr_r <= rd_addr_r + BEAT_BYTES;
      rd_left_r <= rd_left_r - 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_left_r <= '0;
    end else if (ar_fire) begin
      rd_out_left_r <= i_axi_arlen;
    end else if (r_fire) begin
      rd_out_left_r <= rd_out_left_r - 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_outstanding_r <= '0;
      rd_owner_r       <= OWNER_NOISE;
    end else begin
      rd_outstanding_r <= rd_outstanding_r + RLEVEL_W'(rd_fire) - RLEVEL_W'(rd_answer);
      if (rd_fire) begin
        rd_owner_r <= rd_target;
      end
    end
  end

  always_comb begin
    rfifo_push = rd_local_go || rd_answer;
    if (rd_answer) begin
      rfifo_entry.data = i_tab_rdata[rd_owner_r];
      rfifo_entry.resp = RESP_OKAY;
    end else begin
      rfifo_entry.data = '0;
      rfifo_entry.resp = rd_burst_ok_r ? RESP_DECERR : RESP_SLVERR;
    end
  end

  tol_fifo #(
      .DEPTH(RFIFO_DEPTH),
      .WIDTH($bits(rd_entry_t))
  ) u_read_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(rfifo_push),
      .o_ready(rfifo_ready),
      .i_data (rfifo_entry),
      .o_valid(rfifo_valid),
      .i_ready(i_axi_rready),
      .o_data (rfifo_head),
      .o_level(rfifo_level)
  );

  assign o_axi_rvalid = i_rst_n && rfifo_valid;
  assign o_axi_rid    = rd_id_r;
  assign o_axi_rdata  = rfifo_head.data;
  // The FIFO data is not reset, so RRESP reads OKAY while RVALID is low.
  assign o_axi_rresp  = o_axi_rvalid ? rfifo_head.resp : RESP_OKAY;
  assign o_axi_rlast  = (rd_out_left_r == 8'd0);
  assign r_fire       = o_axi_rvalid && i_axi_rready;

  // ===========================================================================
  // Table bus arbitration
  // ===========================================================================
  // A request that was not taken stays on the bus unchanged until its owner
  // takes it, and reads and writes alternate when both wait.
  logic               wr_request;
  logic               pick_read;
  logic               bus_valid;
  logic [OWNER_W-1:0] bus_owner;
  logic               bus_fire;
  logic               hold_r;
  logic               hold_read_r;
  logic               prefer_read_r;
  logic               rd_held;
  logic               rd_copy;
  logic               rd_copy_r;

  assign wr_request = wfifo_valid && wfifo_head.ok;
  assign pick_read  = hold_r ? hold_read_r : (rd_request && (!wr_request || prefer_read_r));
  assign bus_valid  = pick_read ? rd_request : wr_request;
  assign bus_owner  = pick_read ? rd_target : wfifo_head.owner;
  assign bus_fire   = bus_valid && i_tab_ready[bus_owner];
  assign rd_fire    = bus_fire && pick_read;
  assign wfifo_pop  = wfifo_valid && (!wfifo_head.ok || (bus_fire && !pick_read));

  // A waiting read keeps the physical copy of its first offer, because a swap
  // performed while it waits would otherwise change the request under its valid.
  assign rd_held    = hold_r && hold_read_r;
  assign rd_copy    = rd_held ? rd_copy_r : (rd_addr_r[TAB_COPY_BIT] ~^ i_active_copy);

  always_comb begin
    o_tab_valid = '0;
    if (bus_valid && i_rst_n) begin
      o_tab_valid[bus_owner] = 1'b1;
    end
    if (pick_read) begin
      o_tab = table_request(1'b0, rd_copy, rd_addr_r, '0, '0);
    end else begin
      o_tab = wfifo_head.req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= 1'b0;
      hold_read_r   <= 1'b0;
      prefer_read_r <= 1'b0;
      rd_copy_r     <= 1'b0;
    end else begin
      hold_r      <= bus_valid && !bus_fire;
      hold_read_r <= pick_read;
      rd_copy_r   <= rd_copy;
      if (bus_fire) begin
        prefer_read_r <= !pick_read;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_wlast_matches;
    @(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (i_axi_wlast == (wr_left_r == 8'd0));
  endproperty
  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_axi_awvalid && !o_axi_awready) |=> $stable(
        i_axi_awaddr
    );
  endproperty
  property p_b_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_axi_bvalid && !i_axi_bready) |=> (o_axi_bvalid && $stable(
        o_axi_bresp
    ));
  endproperty
  property p_r_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_axi_rvalid && !i_axi_rready) |=> (o_axi_rvalid && $stable(
        o_axi_rdata
    ) && $stable(
        o_axi_rlast
    ));
  endproperty
  property p_answer_room;
    @(posedge i_clk) disable iff (!i_rst_n) rfifo_push |-> rfifo_ready;
  endproperty
  property p_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tab_rvalid != '0) |->
      ((rd_outstanding_r != '0) && $onehot(
        i_tab_rvalid
    ) && i_tab_rvalid[rd_owner_r]);
  endproperty
  property p_bus_hold;
    @(posedge i_clk) disable iff (!i_rst_n) (bus_valid && !bus_fire) |=> (bus_valid && $stable(
        o_tab
    ) && $stable(
        o_tab_valid
    ));
  endproperty
  property p_one_owner;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_tab_valid
    );
  endproperty
  a_wlast_matches :
  assert property (p_wlast_matches);
  a_aw_stable :
  assert property (p_aw_stable);
  a_b_hold :
  assert property (p_b_hold);
  a_r_hold :
  assert property (p_r_hold);
  a_answer_room :
  assert property (p_answer_room);
  a_answer_expected :
  assert property (p_answer_expected);
  a_bus_hold :
  assert property (p_bus_hold);
  a_one_owner :
  assert property (p_one_owner);

  // no write can wait across a swap, so every write on the bus targets the shadow
  property p_write_shadow;
    @(posedge i_clk) disable iff (!i_rst_n) wr_request |-> (wfifo_head.req.copy != i_active_copy);
  endproperty
  a_write_shadow :
  assert property (p_write_shadow);
`endif

endmodule

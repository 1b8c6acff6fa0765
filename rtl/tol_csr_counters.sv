// =============================================================================
// tol_csr_counters.sv : fault counters, activity registers, interrupt status
// =============================================================================

module tol_csr_counters #(
    parameter int unsigned INC_W = 5
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic [tol_pkg::COUNTER_NUM-1:0][INC_W-1:0] i_count_inc,
    input  logic [tol_pkg::COUNTER_NUM-1:0]            i_count_clear,
    output logic [tol_pkg::COUNTER_NUM-1:0][     31:0] o_count,
    input  logic                                       i_record_done,
    input  logic                                       i_rounds_inc,
    input  logic                                       i_latency_valid,
    input  logic [                    31:0]            i_latency,
    input  logic                                       i_latency_clear,
    output logic [                    31:0]            o_windows,
    output logic [                    31:0]            o_rounds,
    output logic [                    31:0]            o_latency_max,
    input  logic                                       i_swap_done,
    input  logic                                       i_drain_done,
    input  logic [    tol_pkg::IRQ_NUM-1:0]            i_irq_clear,
    output logic [    tol_pkg::IRQ_NUM-1:0]            o_irq_status
);

  import tol_pkg::*;

  // ===========================================================================
  // Fault counters
  // ===========================================================================
  // A clear and the events of the same cycle meet here, and the events win:
  // the counter restarts from zero and takes them. The slots behind the
  // interrupt-only bits are held at zero.
  logic [COUNTER_NUM-1:0][31:0] count_r;
  logic [COUNTER_NUM-1:0][31:0] count_nxt;

  always_comb begin
    for (int unsigned class_index = 0; class_index < COUNTER_NUM; class_index++) begin
      logic [32:0] sum;
      sum = 33'(i_count_clear[class_index] ? 32'd0 : count_r[class_index])
          + 33'(i_count_inc[class_index]);
      if (!COUNTER_MAPPED[class_index]) begin
        count_nxt[class_index] = '0;
      end else if (sum[32]) begin
        count_nxt[class_index] = 32'hFFFF_FFFF;
      end else begin
        count_nxt[class_index] = sum[31:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // ===========================================================================
  // Activity registers
  // ===========================================================================
  logic [31:0] windows_r;
  logic [31:0] rounds_r;
  logic [31:0] latency_max_r;
  logic [31:0] latency_base;

  assign latency_base = i_latency_clear ? 32'd0 : latency_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      windows_r     <= '0;
      rounds_r      <= '0;
      latency_max_r <= '0;
    end else begin
      windows_r <= windows_r + 32'(i_record_done);
      rounds_r  <= rounds_r + 32'(i_rounds_inc);
      if (i_latency_valid && (i_latency > latency_base)) begin
        latency_max_r <= i_latency;
      end else begin
        latency_max_r <= latency_base;
      end
    end
  end

  assign o_windows     = windows_r;
  assign o_rounds      = rounds_r;
  assign o_latency_max = latency_max_r;

  // ===========================================================================
  // Interrupt status
  // ===========================================================================
  logic [IRQ_NUM-1:0] irq_status_r;
  logic [IRQ_NUM-1:0] irq_set;

  always_comb begin
    for (int unsigned class_index = 0; class_index < COUNTER_NUM; class_index++) begin
      irq_set[class_index] = COUNTER_MAPPED[class_index] && (i_count_inc[class_index] != '0);
    end
    irq_set[IRQ_WINDOW]    = i_record_done;
    irq_set[IRQ_SWAP_DONE] = i_swap_done;
    irq_set[IRQ_DRAIN]     = i_drain_done;
  end

  // set wins over a clear of the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~i_irq_clear) | irq_set;
    end
  end

  assign o_irq_status = irq_status_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  property p_count_saturates;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((count_r[0] == 32'hFFFF_FFFF) && !i_count_clear[0]) |=> (count_r[0] == 32'hFFFF_FFFF);
  endproperty
  property p_latency_max_grows;
    @(posedge i_clk) disable iff (!i_rst_n) !i_latency_clear |=> (latency_max_r >= $past(
        latency_max_r
    ));
  endproperty
  property p_irq_set_wins;
    @(posedge i_clk) disable iff (!i_rst_n) (irq_set != '0) |=> ((irq_status_r & $past(
        irq_set
    )) == $past(
        irq_set
    ));
  endproperty
  logic sva_unmapped_zero;

  always_comb begin
    sva_unmapped_zero = 1'b1;
    for (int unsigned class_index = 0; class_index < COUNTER_NUM; class_index++) begin
      if (!COUNTER_MAPPED[class_index] && (count_r[class_index] != '0)) begin
        sva_unmapped_zero = 1'b0;
      end
    end
  end

  property p_unmapped_zero;
    @(posedge i_clk) disable iff (!i_rst_n) sva_unmapped_zero;
  endproperty
  a_count_saturates :
  assert property (p_count_saturates);
  a_unmapped_zero :
  assert property (p_unmapped_zero);
  a_latency_max_grows :
  assert property (p_latency_max_grows);
  a_irq_set_wins :
  assert property (p_irq_set_wins);
`endif

endmodule

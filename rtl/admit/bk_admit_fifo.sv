// ============================================================================
// bk_admit_fifo.sv : per-channel event queue with shot discard
// ============================================================================

module bk_admit_fifo
  import bk_pkg::*;
  import bk_admit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // write side
    input logic  i_push,
    input qent_t i_push_entry,

    // head side
    input  logic  i_pop,
    input  logic  i_flush,
    input  logic  i_tail,
    output logic  o_head_valid,
    output qent_t o_head,

    // occupancy per shot slot
    output logic [QCNT_W-1:0]             o_count,
    output logic [       1:0][QCNT_W-1:0] o_queued,
    output logic [       1:0][QCNT_W-1:0] o_queued_g,

    // entries removed without service this cycle
    output logic  [QCNT_W-1:0] o_removed,
    output hbin_t              o_removed_bin,
    output logic               o_removed_bank
);

  qdata_t [FIFO_DEPTH-1:0]             mem_r;
  qdata_t                              push_data;
  logic                                front_r;
  logic                                front_nxt;
  logic   [    QPTR_W-1:0]             rd_r;
  logic   [    QPTR_W-1:0]             rd_nxt;
  logic   [    QCNT_W-1:0]             count;
  logic   [           1:0][QCNT_W-1:0] queued_r;
  logic   [           1:0][QCNT_W-1:0] queued_nxt;
  logic   [           1:0][QCNT_W-1:0] queued_g_r;
  logic   [           1:0][QCNT_W-1:0] queued_g_nxt;

  qent_t                               head;
  logic                                head_slot;
  logic                                pop_g;
  logic   [    QCNT_W-1:0]             rest_head;
  logic   [    QCNT_W-1:0]             rest_head_g;
  logic   [    QCNT_W-1:0]             keep_head;
  logic   [    QCNT_W-1:0]             keep_head_g;
  logic   [    QPTR_W-1:0]             front_skip;
  logic   [    QPTR_W-1:0]             write_pos;
  logic   [    QPTR_W-1:0]             removed_pos;

  // ==========================================================================
  // Head
  // ==========================================================================

  // The queue holds at most two shot segments, the older one in front, and
  // the guaranteed entries lead their segment. Slot and guaranteed flag of
  // the head therefore follow from the counts and are not stored.
  assign count           = queued_r[0] + queued_r[1];
  assign head_slot       = (queued_r[front_r] != '0) ? front_r : !front_r;
  assign head.bin        = mem_r[rd_r].bin;
  assign head.bank       = mem_r[rd_r].bank;
  assign head.slot       = head_slot;
  assign head.guaranteed = (queued_g_r[head_slot] != '0);
  assign o_head_valid    = (count != '0);
  assign o_head          = head;
  assign pop_g           = i_pop && head.guaranteed;

  // ==========================================================================
  // Discard arithmetic
  // ==========================================================================

  // The head slot's segment always sits at the front, so a flush moves the
  // read pointer past it and a tail discard shortens it to its guaranteed
  // entries, which lead the segment.
  always_comb begin
    rest_head   = queued_r[head_slot] - QCNT_W'(i_pop);
    rest_head_g = queued_g_r[head_slot] - QCNT_W'(pop_g);
    keep_head   = rest_head;
    keep_head_g = rest_head_g;
    if (i_flush) begin
      keep_head   = '0;
      keep_head_g = '0;
    end else if (i_tail) begin
      keep_head = rest_head_g;
    end
    front_skip = i_flush ? QPTR_W'(rest_head) : '0;
  end

  assign o_removed      = rest_head - keep_head;
  assign removed_pos    = rd_r + QPTR_W'(i_pop) + QPTR_W'(keep_head);
  assign o_removed_bin  = mem_r[removed_pos].bin;
  assign o_removed_bank = mem_r[removed_pos].bank;

  // ==========================================================================
  // Next state
  // ==========================================================================

  always_comb begin
    queued_nxt              = queued_r;
    queued_g_nxt            = queued_g_r;
    queued_nxt[head_slot]   = keep_head;
    queued_g_nxt[head_slot] = keep_head_g;
    rd_nxt                  = rd_r + QPTR_W'(i_pop) + front_skip;
    // Only a tail discard moves the write position back, so the service pick
    // reaches it through a single increment.
    if (i_tail && !i_flush) begin
      write_pos = rd_r + QPTR_W'(queued_g_r[head_slot]) + QPTR_W'(i_pop && !head.guaranteed);
    end else begin
      write_pos = rd_r + QPTR_W'(count);
    end
    front_nxt = head_slot;
    if (i_push) begin
      queued_nxt[i_push_entry.slot] = queued_nxt[i_push_entry.slot] + 1'b1;
      if (i_push_entry.guaranteed) begin
        queued_g_nxt[i_push_entry.slot] = queued_g_nxt[i_push_entry.slot] + 1'b1;
      end
    end
    if (queued_nxt[front_nxt] == '0) begin
      front_nxt = !front_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r       <= '0;
      front_r    <= 1'b0;
      queued_r   <= '0;
      queued_g_r <= '0;
    end else begin
      rd_r       <= rd_nxt;
      front_r    <= front_nxt;
      queued_r   <= queued_nxt;
      queued_g_r <= queued_g_nxt;
    end
  end

  assign push_data.bin  = i_push_entry.bin;
  assign push_data.bank = i_push_entry.bank;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[write_pos] <= push_data;
    end
  end

  assign o_count    = count;
  assign o_queued   = queued_r;
  assign o_queued_g = queued_g_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && (count != '0)) begin
      assert (queued_r[front_r] != '0);
    end
  end
`endif

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (count - QCNT_W'(i_pop) - o_removed) < DEPTH_Q;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) (i_pop || i_flush || i_tail) |-> o_head_valid;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);

  property p_guaranteed_within;
    @(posedge i_clk) disable iff (!i_rst_n)
      queued_g_r[0] <= queued_r[0] && queued_g_r[1] <= queued_r[1];
  endproperty
  a_guaranteed_within :
  assert property (p_guaranteed_within);

  // a tail discard must not leave a hole in front of the other slot
  property p_tail_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tail && !i_flush && o_removed != '0) |-> queued_r[!head_slot] == '0;
  endproperty
  a_tail_alone :
  assert property (p_tail_alone);

  // a new entry joins the back segment, guaranteed entries lead it
  property p_push_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_push && i_push_entry.guaranteed)
        |-> queued_r[i_push_entry.slot] == queued_g_r[i_push_entry.slot];
  endproperty
  a_push_order :
  assert property (p_push_order);

  property p_push_not_front;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_push && (i_push_entry.slot == head_slot) && (keep_head != '0))
        |-> queued_r[!head_slot] == '0;
  endproperty
  a_push_not_front :
  assert property (p_push_not_front);

  // guaranteed entries are never discarded, including at retirement
  property p_keep_guaranteed;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush |-> rest_head_g == '0;
  endproperty
  a_keep_guaranteed :
  assert property (p_keep_guaranteed);
`endif

endmodule

// ============================================================================
// bk_rec_buf.sv : two-column record buffer and record stream
// ============================================================================

module bk_rec_buf
  import bk_pkg::*;
#(
    parameter int ECHO_MAX = REC_BEATS_MAX - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // records from the DSP path, never stalled
    input logic             i_rec_valid,
    input rec_kind_e        i_rec_kind,
    input logic      [63:0] i_rec_data,

    // record stream
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,
    output logic        o_tlast,

    // column events, one-cycle pulses
    output logic o_col_ready,
    output logic o_col_drop,
    output logic o_col_done,
    output logic o_rec_err
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int NUM_SLOTS = 2;
  localparam int WORD_W = 8;  // word index within a slot
  localparam int RAM_DEPTH = 512;
  localparam int RAM_ADDR_W = 9;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_PTR_W = 2;
  localparam int COUNT_LSB = 48;  // header count field

  localparam logic [WORD_W-1:0] ECHO_LIMIT = ECHO_MAX[WORD_W-1:0];
  localparam logic [WORD_W-1:0] ECHO_OVER = ECHO_LIMIT + 1'b1;
  localparam logic [OUT_PTR_W-1:0] OUT_FULL = OUT_DEPTH[OUT_PTR_W-1:0];
  localparam logic [OUT_PTR_W-1:0] OUT_LAST = OUT_FULL - 1'b1;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // write side
  logic                                   wr_active_r;
  logic                                   wr_drop_r;
  logic                                   wr_slot_r;
  logic [         WORD_W-1:0]             wr_count_r;
  logic [63:COUNT_LSB+WORD_W]             header_hi_r;
  logic [      COUNT_LSB-1:0]             header_lo_r;

  // slots and ready queue
  logic [      NUM_SLOTS-1:0]             slot_alloc_r;
  logic [      NUM_SLOTS-1:0][WORD_W-1:0] slot_count_r;
  logic [                1:0]             q_count_r;
  logic                                   q_first_r;

  // read side
  logic [         WORD_W-1:0]             rd_word_r;
  logic                                   inflight_r;
  logic                                   inflight_last_r;
  logic                                   inflight_slot_r;

  // output FIFO
  logic [      OUT_DEPTH-1:0][      63:0] fifo_data_r;
  logic [      OUT_DEPTH-1:0]             fifo_last_r;
  logic [      OUT_DEPTH-1:0]             fifo_slot_r;
  logic [      OUT_PTR_W-1:0]             fifo_wr_ptr_r;
  logic [      OUT_PTR_W-1:0]             fifo_rd_ptr_r;
  logic [      OUT_PTR_W-1:0]             fifo_count_r;

  logic                                   rec_start;
  logic                                   rec_echo;
  logic                                   rec_end;
  logic                                   rec_end_drop;
  logic                                   err_start;
  logic                                   err_orphan;
  logic                                   err_over;
  logic                                   err_drop;
  logic [      NUM_SLOTS-1:0]             slot_free;
  logic                                   alloc_slot;
  logic                                   start_ok;
  logic                                   start_drop;
  logic                                   echo_seen;
  logic                                   echo_write;
  logic                                   end_ok;
  logic                                   end_drop;
  logic                                   over_drop;
  logic [               63:0]             header_final;

  logic                                   ram_a_en;
  logic [     RAM_ADDR_W-1:0]             ram_a_addr;
  logic [               63:0]             ram_a_wdata;
  logic [               63:0]             ram_a_rdata;
  logic [     RAM_ADDR_W-1:0]             ram_b_addr;
  logic [               63:0]             ram_b_rdata;

  logic                                   rd_slot;
  logic                                   rd_last;
  logic                                   rd_go;
  logic                                   q_pop;
  logic                                   out_valid;
  logic                                   out_pop;
  logic                                   out_last;
  logic                                   out_slot;
  logic                                   release_col;
  logic [      NUM_SLOTS-1:0]             release_mask;
  logic [      NUM_SLOTS-1:0]             drop_mask;
  logic [      NUM_SLOTS-1:0]             alloc_mask;
  logic [      NUM_SLOTS-1:0]             abort_mask;

  // ==========================================================================
  // Record decode
  // ==========================================================================

  assign rec_start    = i_rec_valid && (i_rec_kind == REC_START);
  assign rec_echo     = i_rec_valid && (i_rec_kind == REC_ECHO);
  assign rec_end      = i_rec_valid && (i_rec_kind == REC_END);
  assign rec_end_drop = i_rec_valid && (i_rec_kind == REC_END_DROP);

  // A start inside an open column drops that column whole and frees its slot
  // for the new one. An echo or end outside a column is ignored. An echo past
  // the 128th of a column, which needs a lost end and a lost start, drops the
  // column whole and is counted once. All three are counted as protocol
  // errors, and none touches a column already queued.
  assign echo_seen    = rec_echo && wr_active_r;
  assign err_start    = rec_start && wr_active_r;
  assign err_orphan   = (rec_echo || rec_end || rec_end_drop) && !wr_active_r;
  assign err_over     = echo_seen && (wr_count_r == ECHO_LIMIT);
  assign err_drop     = err_start && !wr_drop_r;
  assign abort_mask   = err_drop ? NUM_SLOTS'(1) << wr_slot_r : '0;

  // A slot whose last beat leaves in this cycle can take a new column at once.
  assign slot_free    = ~slot_alloc_r | release_mask | abort_mask;
  assign alloc_slot   = ~slot_free[0];
  assign start_ok     = rec_start && (|slot_free);
  assign start_drop   = rec_start && !(|slot_free);

  assign echo_write   = echo_seen && !wr_drop_r && (wr_count_r < ECHO_LIMIT);
  assign end_ok       = rec_end && wr_active_r && !wr_drop_r;
  // a start inside an open column ends it as a drop
  assign end_drop     = (rec_end_drop || rec_start) && wr_active_r && !wr_drop_r;
  assign over_drop    = err_over && !wr_drop_r;

  assign header_final = {header_hi_r, wr_count_r, header_lo_r};

  // ==========================================================================
  // Column writer
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r <= 1'b0;
      wr_drop_r   <= 1'b0;
      wr_slot_r   <= 1'b0;
      wr_count_r  <= '0;
      header_hi_r <= '0;
      header_lo_r <= '0;
    end else begin
      if (rec_start) begin
        wr_active_r <= 1'b1;
        wr_drop_r   <= start_drop;
        wr_slot_r   <= alloc_slot;
        wr_count_r  <= '0;
        header_hi_r <= i_rec_data[63:COUNT_LSB+WORD_W];
        header_lo_r <= i_rec_data[COUNT_LSB-1:0];
      end else if (rec_end || rec_end_drop) begin
        wr_active_r <= 1'b0;
        wr_drop_r   <= 1'b0;
      end else if (echo_seen && wr_count_r != ECHO_OVER) begin
        // dropped columns count too, and the count stops one past the limit
        wr_count_r <= wr_count_r + 1'b1;
        if (err_over) begin
          wr_drop_r <= 1'b1;
        end
      end
    end
  end

  // Echoes go after word 0, and the header with its final count goes to
  // word 0 when the column ends.
  assign ram_a_en    = echo_write || end_ok;
  assign ram_a_addr  = {wr_slot_r, echo_write ? (wr_count_r + 1'b1) : WORD_W'(0)};
  assign ram_a_wdata = echo_write ? i_rec_data : header_final;

  // ==========================================================================
  // Slot ownership and ready queue
  // ==========================================================================

  assign alloc_mask  = start_ok ? NUM_SLOTS'(1) << alloc_slot : '0;
  assign drop_mask   = (end_drop || over_drop) ? NUM_SLOTS'(1) << wr_slot_r : '0;

  assign rd_slot     = q_first_r;
  assign rd_last     = (rd_word_r == slot_count_r[rd_slot]);
  assign rd_go       = (q_count_r != 2'd0) && ((fifo_count_r + OUT_PTR_W'(inflight_r)) < OUT_FULL);
  assign q_pop       = rd_go && rd_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_alloc_r <= '0;
      slot_count_r <= '0;
      q_count_r    <= '0;
      q_first_r    <= 1'b0;
    end else begin
      slot_alloc_r <= (slot_alloc_r & ~release_mask & ~drop_mask) | alloc_mask;

      if (end_ok) begin
        slot_count_r[wr_slot_r] <= wr_count_r;
      end

      // both slots queued means neither is filling, so a push meets at most
      // one queued column
      case ({
        end_ok, q_pop
      })
        2'b10: begin
          q_count_r <= q_count_r + 2'd1;
          if (q_count_r == 2'd0) begin
            q_first_r <= wr_slot_r;
          end
        end
        2'b01: begin
          q_count_r <= q_count_r - 2'd1;
          q_first_r <= ~q_first_r;
        end
        2'b11: begin
          if (q_count_r == 2'd1) begin
            q_first_r <= wr_slot_r;
          end else begin
            q_first_r <= ~q_first_r;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Column reader
  // ==========================================================================

  // Reads run ahead of the stream by the RAM latency. The FIFO is deep enough
  // that the credit check needs only registered state, with one beat per
  // cycle under continuous ready.
  assign ram_b_addr = {rd_slot, rd_word_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r       <= '0;
      inflight_r      <= 1'b0;
      inflight_last_r <= 1'b0;
      inflight_slot_r <= 1'b0;
    end else begin
      if (rd_go) begin
        rd_word_r <= rd_last ? '0 : rd_word_r + 1'b1;
      end
      inflight_r      <= rd_go;
      inflight_last_r <= rd_last;
      inflight_slot_r <= rd_slot;
    end
  end

  bk_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(64)
  ) u_ram (
      .i_clk    (i_clk),
      .i_a_en   (ram_a_en),
      .i_a_we   (ram_a_en),
      .i_a_addr (ram_a_addr),
      .i_a_wdata(ram_a_wdata),
      .o_a_rdata(ram_a_rdata),
      .i_b_en   (rd_go),
      .i_b_we   (1'b0),
      .i_b_addr (ram_b_addr),
      .i_b_wdata(64'd0),
      .o_b_rdata(ram_b_rdata)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  function automatic logic [OUT_PTR_W-1:0] ptr_inc(input logic [OUT_PTR_W-1:0] ptr);
    return (ptr == OUT_LAST) ? '0 : ptr + 1'b1;
  endfunction

  assign out_valid    = (fifo_count_r != '0);
  assign out_pop      = out_valid && i_tready;
  assign out_last     = fifo_last_r[fifo_rd_ptr_r];
  assign out_slot     = fifo_slot_r[fifo_rd_ptr_r];
  assign release_col  = out_pop && out_last;
  assign release_mask = release_col ? NUM_SLOTS'(1) << out_slot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_ptr_r <= '0;
      fifo_rd_ptr_r <= '0;
      fifo_count_r  <= '0;
      fifo_last_r   <= '0;
    end else begin
      if (inflight_r) begin
        fifo_wr_ptr_r              <= ptr_inc(fifo_wr_ptr_r);
        fifo_last_r[fifo_wr_ptr_r] <= inflight_last_r;
      end
      if (out_pop) begin
        fifo_rd_ptr_r <= ptr_inc(fifo_rd_ptr_r);
      end
      fifo_count_r <= fifo_count_r + OUT_PTR_W'(inflight_r) - OUT_PTR_W'(out_pop);
    end
  end

  // Data and slot storage need no reset, because the count qualifies them.
  // The last flags are reset with the pointers, so o_tlast is known in reset.
  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      fifo_data_r[fifo_wr_ptr_r] <= ram_b_rdata;
      fifo_slot_r[fifo_wr_ptr_r] <= inflight_slot_r;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_tvalid    = out_valid && i_rst_n;
  assign o_tdata     = fifo_data_r[fifo_rd_ptr_r];
  assign o_tlast     = out_last;

  assign o_col_ready = end_ok;
  assign o_col_drop  = start_drop || end_drop || over_drop;
  assign o_col_done  = release_col;
  assign o_rec_err   = err_start || err_orphan || err_over;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic unused_rdata;
  assign unused_rdata = ^ram_a_rdata;

  // stream handshake
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid && $stable(o_tdata) && $stable(o_tlast));

  a_stream_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid |-> !$isunknown({o_tdata, o_tlast}));

  // record protocol errors are recovered, so they are covered and counted
  c_start_in_column :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rec_start && wr_active_r && !wr_drop_r);

  c_record_outside_column :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (rec_echo || rec_end) && !wr_active_r);

  c_echo_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) over_drop);

  a_error_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_start && wr_active_r) || ((rec_echo || rec_end || rec_end_drop) && !wr_active_r)
      || (rec_echo && wr_count_r == ECHO_LIMIT && wr_active_r) |-> o_rec_err);

  a_error_drops_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_start && wr_active_r && !wr_drop_r |-> o_col_drop && start_ok);

  // a kept column never holds more than 128 echoes
  a_echo_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_active_r && !wr_drop_r |-> wr_count_r <= ECHO_LIMIT);

  a_overflow_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_echo && wr_active_r && !wr_drop_r && wr_count_r == ECHO_LIMIT |-> o_col_drop ##1 wr_drop_r);

  // slot accounting
  a_filling_slot_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_active_r && !wr_drop_r |-> slot_alloc_r[wr_slot_r]);

  a_queued_slots_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (q_count_r != 2'd0 |-> slot_alloc_r[q_first_r]) and
    (q_count_r == 2'd2 |-> slot_alloc_r == 2'b11));

  a_filling_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_active_r && !wr_drop_r && q_count_r != 2'd0 |->
      q_count_r == 2'd1 && q_first_r != wr_slot_r);

  a_slot_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      slot_alloc_r
  ) >= int'(q_count_r) + int'(wr_active_r && !wr_drop_r));

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_col |-> slot_alloc_r[out_slot]);

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(fifo_count_r) + int'(inflight_r) <= OUT_DEPTH);

  a_drop_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({start_drop, end_drop, over_drop}));

  // Every held slot belongs to the filling column, a queued column or the
  // column leaving the stream, so no closed column keeps a slot.
  logic [NUM_SLOTS-1:0] draining_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= '0;
    end else begin
      draining_r <= (draining_r & ~release_mask) | (q_pop ? NUM_SLOTS'(1) << rd_slot : '0);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_owner
    a_slot_has_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_alloc_r[s] |->
        (wr_active_r && !wr_drop_r && wr_slot_r == s[0]) ||
        (q_count_r == 2'd2) || (q_count_r == 2'd1 && q_first_r == s[0]) ||
        draining_r[s]);
  end

  // Whole columns on the stream. An observer keeps each column as its
  // records give it, in one of three buffers, and every beat must come from
  // the oldest column that ended whole: its header with the echo count, then
  // its echoes in order, with last on the final one. A dropped column is never
  // owed, so none of its beats can pass.
  localparam int SHADOW_N = 3;

  logic [          63:0] shadow_r      [SHADOW_N][ECHO_MAX+1];
  logic                  shadow_open_r;
  logic                  shadow_kept_r;
  logic [           1:0] shadow_buf_r;
  logic [    WORD_W-1:0] shadow_count_r;
  logic [           1:0] shadow_pick;
  logic [           1:0] owed_n_r;
  logic [1:0][      1:0] owed_buf_r;
  logic [1:0][WORD_W-1:0] owed_count_r;
  logic [    WORD_W-1:0] out_pos_r;
  logic [          63:0] shadow_header;
  logic [          63:0] shadow_expect;
  logic                  stream_beat;
  logic                  stream_done;
  logic [           1:0] owed_after;

  assign stream_beat = o_tvalid && i_tready;
  assign stream_done = stream_beat && o_tlast;
  assign owed_after  = owed_n_r - 2'(stream_done);

  always_comb begin
    shadow_pick = 2'd2;
    for (int b = SHADOW_N - 1; b >= 0; b--) begin
      if (!((owed_n_r != '0 && owed_buf_r[0] == 2'(b))
            || (owed_n_r == 2'd2 && owed_buf_r[1] == 2'(b)))) begin
        shadow_pick = 2'(b);
      end
    end
    shadow_header = shadow_r[owed_buf_r[0]][0];
    shadow_header[COUNT_LSB+:WORD_W] = owed_count_r[0];
    shadow_expect = (out_pos_r == '0) ? shadow_header : shadow_r[owed_buf_r[0]][out_pos_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_open_r  <= 1'b0;
      shadow_kept_r  <= 1'b0;
      shadow_buf_r   <= '0;
      shadow_count_r <= '0;
      owed_n_r       <= '0;
      owed_buf_r     <= '0;
      owed_count_r   <= '0;
      out_pos_r      <= '0;
    end else begin
      // a START finds a slot unless two columns stay owed after this cycle
      if (rec_start) begin
        shadow_open_r  <= 1'b1;
        shadow_kept_r  <= owed_after < 2'd2;
        shadow_buf_r   <= shadow_pick;
        shadow_count_r <= '0;
      end else if (rec_end || rec_end_drop) begin
        shadow_open_r <= 1'b0;
      end else if (rec_echo && shadow_open_r && shadow_count_r != ECHO_OVER) begin
        shadow_count_r <= shadow_count_r + 1'b1;
      end

      if (stream_beat) begin
        out_pos_r <= o_tlast ? '0 : out_pos_r + 1'b1;
      end
      if (stream_done) begin
        owed_buf_r[0]   <= owed_buf_r[1];
        owed_count_r[0] <= owed_count_r[1];
      end
      if (o_col_ready) begin
        if (owed_after == 2'd1) begin
          owed_buf_r[1]   <= shadow_buf_r;
          owed_count_r[1] <= shadow_count_r;
        end else begin
          owed_buf_r[0]   <= shadow_buf_r;
          owed_count_r[0] <= shadow_count_r;
        end
      end
      owed_n_r <= owed_after + 2'(o_col_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_start) begin
      shadow_r[shadow_pick][0] <= i_rec_data;
    end else if (rec_echo && shadow_open_r && shadow_count_r < ECHO_LIMIT) begin
      shadow_r[shadow_buf_r][shadow_count_r+1'b1] <= i_rec_data;
    end
  end

  a_column_ends_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_ready |-> shadow_open_r && shadow_count_r <= ECHO_LIMIT && owed_after < 2'd2);

  a_column_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_end && shadow_open_r) |-> o_col_ready == (shadow_kept_r && shadow_count_r <= ECHO_LIMIT));

  a_column_ready_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_ready |-> rec_end);

  a_column_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid |-> owed_n_r != '0 && o_tdata == shadow_expect
                 && o_tlast == (out_pos_r == owed_count_r[0]));
`endif
// verilog_format: on

endmodule

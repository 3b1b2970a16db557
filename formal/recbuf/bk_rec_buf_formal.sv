// ============================================================================
// bk_rec_buf_formal.sv : whole-column record stream proof harness
// ============================================================================

module bk_rec_buf_formal
  import bk_pkg::*;
#(
    parameter int ECHO_MAX = 3
) (
    input logic       i_clk,
    input logic       i_rec_valid,
    input logic [1:0] i_rec_kind,
    input logic [7:0] i_count_field,
    input logic       i_tready
);

  localparam int ID_W = 8;
  localparam int POS_W = 8;
  localparam int COUNT_LSB = 48;
  localparam logic [POS_W-1:0] ECHO_LIMIT = POS_W'(ECHO_MAX);
  localparam logic [POS_W-1:0] ECHO_OVER = POS_W'(ECHO_MAX + 1);

  // ==========================================================================
  // Reset and record stream
  // ==========================================================================

  // The proof starts from this initial value, which only the formal tools see.

  /* verilator lint_off PROCASSINIT */

  logic init_r = 1'b1;

  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  assign rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Every beat carries its column number and echo index, and a header its
  // flag. The count field of a header is free, because the buffer fills it.
  function automatic logic [63:0] header_tag(input logic [ID_W-1:0] id,
                                             input logic [POS_W-1:0] count);
    header_tag = '0;
    header_tag[63] = 1'b1;
    header_tag[COUNT_LSB+:POS_W] = count;
    header_tag[POS_W+:ID_W] = id;
  endfunction

  function automatic logic [63:0] echo_tag(input logic [ID_W-1:0] id,
                                           input logic [POS_W-1:0] index);
    echo_tag = '0;
    echo_tag[POS_W+:ID_W] = id;
    echo_tag[POS_W-1:0] = index;
  endfunction

  rec_kind_e             rec_kind;
  logic      [     63:0] rec_data;
  logic                  rec_start;
  logic                  rec_echo;
  logic                  rec_close;

  logic      [ ID_W-1:0] next_id_r;
  logic                  open_r;
  logic      [ ID_W-1:0] open_id_r;
  logic      [POS_W-1:0] open_count_r;
  logic                  open_kept_r;
  logic                  slot_left;

  assign rec_kind = rec_kind_e'(i_rec_kind);
  assign rec_start = i_rec_valid && (rec_kind == REC_START);
  assign rec_echo = i_rec_valid && (rec_kind == REC_ECHO);
  assign rec_close = i_rec_valid && ((rec_kind == REC_END) || (rec_kind == REC_END_DROP));
  assign rec_data = rec_start ? header_tag(
      next_id_r, i_count_field
  ) : echo_tag(
      open_id_r, open_count_r + 1'b1
  );

  // open column as the records describe it
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      next_id_r    <= '0;
      open_r       <= 1'b0;
      open_id_r    <= '0;
      open_count_r <= '0;
      open_kept_r  <= 1'b0;
    end else if (rec_start) begin
      next_id_r    <= next_id_r + 1'b1;
      open_r       <= 1'b1;
      open_id_r    <= next_id_r;
      open_count_r <= '0;
      open_kept_r  <= slot_left;
    end else if (rec_close) begin
      open_r <= 1'b0;
    end else if (rec_echo && open_r && (open_count_r != ECHO_OVER)) begin
      open_count_r <= open_count_r + 1'b1;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic        tvalid;
  logic [63:0] tdata;
  logic        tlast;
  logic        col_ready;
  logic        col_drop;
  logic        col_done;
  logic        rec_err;

  bk_rec_buf #(
      .ECHO_MAX(ECHO_MAX)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_rec_valid(i_rec_valid),
      .i_rec_kind (rec_kind),
      .i_rec_data (rec_data),
      .o_tvalid   (tvalid),
      .i_tready   (i_tready),
      .o_tdata    (tdata),
      .o_tlast    (tlast),
      .o_col_ready(col_ready),
      .o_col_drop (col_drop),
      .o_col_done (col_done),
      .o_rec_err  (rec_err)
  );

  logic unused_outputs;
  assign unused_outputs = ^{col_drop, col_done, rec_err};

  // ==========================================================================
  // Columns owed to the stream
  // ==========================================================================

  // A column is owed from its END, in END order, until its last beat is
  // taken. Its beats must be its header, then echoes 1 to its count.
  logic [      1:0]            owed_n_r;
  logic [      1:0][ ID_W-1:0] owed_id_r;
  logic [      1:0][POS_W-1:0] owed_count_r;
  logic [      1:0]            owed_slot_r;
  logic [POS_W-1:0]            out_pos_r;
  logic                        beat;
  logic                        done;
  logic [     63:0]            expect_data;
  logic                        expect_last;

  assign beat = tvalid && i_tready;
  assign done = beat && tlast;
  assign expect_data = (out_pos_r == '0) ? header_tag(
      owed_id_r[0], owed_count_r[0]
  ) : echo_tag(
      owed_id_r[0], out_pos_r
  );
  assign expect_last = (out_pos_r == owed_count_r[0]);

  // A START finds a free slot unless two columns are owed after this cycle's
  // last beat. The open column's own slot is free again.
  assign slot_left = (owed_n_r - 2'(done)) < 2'd2;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owed_n_r     <= '0;
      owed_id_r    <= '0;
      owed_count_r <= '0;
      owed_slot_r  <= '0;
      out_pos_r    <= '0;
    end else begin
      if (beat) begin
        out_pos_r <= tlast ? '0 : out_pos_r + 1'b1;
      end
      if (done) begin
        owed_id_r[0]    <= owed_id_r[1];
        owed_count_r[0] <= owed_count_r[1];
        owed_slot_r[0]  <= owed_slot_r[1];
      end
      if (col_ready) begin
        if (done ? (owed_n_r == 2'd2) : (owed_n_r == 2'd1)) begin
          owed_id_r[1]    <= open_id_r;
          owed_count_r[1] <= open_count_r;
          owed_slot_r[1]  <= u_dut.wr_slot_r;
        end else begin
          owed_id_r[0]    <= open_id_r;
          owed_count_r[0] <= open_count_r;
          owed_slot_r[0]  <= u_dut.wr_slot_r;
        end
      end
      owed_n_r <= owed_n_r + 2'(col_ready) - 2'(done);
    end
  end

  // ==========================================================================
  // Stream checks
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // only a column that ended whole and within the echo limit is owed
      if (col_ready) begin
        assert (open_r && (open_count_r <= ECHO_LIMIT));
        assert ((owed_n_r - 2'(done)) < 2'd2);
      end

      // and every such column is owed, if it found a slot at its START
      if (i_rec_valid && (rec_kind == REC_END) && open_r) begin
        assert (col_ready == (open_kept_r && (open_count_r <= ECHO_LIMIT)));
      end
      if (col_ready) begin
        assert (i_rec_valid && (rec_kind == REC_END));
      end

      // every beat belongs to the oldest owed column, in order
      if (tvalid) begin
        assert (owed_n_r != '0);
        assert (tdata == expect_data);
        assert (tlast == expect_last);
      end

      // reachable cases
      cover (done && (owed_count_r[0] == 2'd2));
      cover (col_ready && (owed_n_r == 2'd1) && !done);
      cover (col_drop && (owed_n_r == 2'd2));
      cover (done && rec_start && (owed_n_r == 2'd2));
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // The beats still to leave are the FIFO entries, the read in flight and
  // the unread words of the queued columns, in this order. Each is placed in
  // the owed columns by stepping on from the stream position.
  localparam int PEND = 4;
  localparam int OUT_DEPTH = 3;

  logic [ PEND-1:0][      1:0] pend_col;
  logic [ PEND-1:0][POS_W-1:0] pend_pos;
  logic [ PEND-1:0][     63:0] pend_data;
  logic [ PEND-1:0]            pend_last;
  logic [ PEND-1:0]            pend_slot;
  logic [      1:0]            pend_n;
  logic [      1:0]            next_col;
  logic [POS_W-1:0]            next_pos;
  logic [      1:0]            step_col;
  logic [POS_W-1:0]            step_pos;
  logic [      1:0]            fifo_index;
  logic [     63:0]            fifo_word;
  logic                        fifo_last;
  logic                        fifo_slot;

  always_comb begin
    step_col = '0;
    step_pos = out_pos_r;
    for (int j = 0; j < PEND; j++) begin
      pend_col[j]  = step_col;
      pend_pos[j]  = step_pos;
      pend_data[j] = '0;
      pend_last[j] = 1'b0;
      pend_slot[j] = 1'b0;
      if (step_col < 2'd2) begin
        pend_data[j] = (step_pos == '0) ?
            header_tag(owed_id_r[step_col[0]], owed_count_r[step_col[0]]) :
            echo_tag(owed_id_r[step_col[0]], step_pos);
        pend_last[j] = (step_pos == owed_count_r[step_col[0]]);
        pend_slot[j] = owed_slot_r[step_col[0]];
      end
      if (pend_last[j]) begin
        step_col = step_col + 1'b1;
        step_pos = '0;
      end else begin
        step_pos = step_pos + 1'b1;
      end
    end
    pend_n   = u_dut.fifo_count_r + 2'(u_dut.inflight_r);
    next_col = pend_col[pend_n];
    next_pos = pend_pos[pend_n];
  end

  always_comb begin
    if (rst_n) begin
      // writer
      assert (u_dut.wr_active_r == open_r);
      assert (open_count_r <= ECHO_OVER);
      if (open_r) begin
        assert (u_dut.wr_drop_r == !(open_kept_r && (open_count_r <= ECHO_LIMIT)));
        assert (u_dut.wr_count_r == open_count_r);
        assert ({u_dut.header_hi_r, 8'd0, u_dut.header_lo_r} == header_tag(open_id_r, '0));
      end
      if (open_r && !u_dut.wr_drop_r) begin
        assert (open_count_r <= ECHO_LIMIT);
        assert (u_dut.slot_alloc_r[u_dut.wr_slot_r]);
        for (int k = 0; k < 2; k++) begin
          if (k < int'(owed_n_r)) begin
            assert (owed_slot_r[k] != u_dut.wr_slot_r);
          end
        end
        for (int w = 1; w <= ECHO_MAX; w++) begin
          if (POS_W'(w) <= open_count_r) begin
            assert (u_dut.u_ram.mem_r[{u_dut.wr_slot_r, 2'(w)}] == echo_tag(open_id_r, POS_W'(w)));
          end
        end
      end

      // every held slot belongs to the open column or an owed one
      for (int k = 0; k < 2; k++) begin
        if (u_dut.slot_alloc_r[k]) begin
          assert ((open_r && !u_dut.wr_drop_r && (u_dut.wr_slot_r == k[0]))
                  || ((owed_n_r != '0) && (owed_slot_r[0] == k[0]))
                  || ((owed_n_r == 2'd2) && (owed_slot_r[1] == k[0])));
        end
      end

      // owed columns
      assert (owed_n_r <= 2'd2);
      assert (u_dut.q_count_r <= 2'd2);
      if (owed_n_r == '0) begin
        assert (out_pos_r == '0);
      end
      if (owed_n_r == 2'd2) begin
        assert (owed_slot_r[0] != owed_slot_r[1]);
      end
      for (int k = 0; k < 2; k++) begin
        if (k < int'(owed_n_r)) begin
          assert (owed_count_r[k] <= ECHO_LIMIT);
          assert (u_dut.slot_alloc_r[owed_slot_r[k]]);
        end
      end
      assert (out_pos_r <= owed_count_r[0]);

      // output FIFO and the read in flight
      assert (u_dut.fifo_rd_ptr_r < 2'(OUT_DEPTH));
      assert (u_dut.fifo_wr_ptr_r < 2'(OUT_DEPTH));
      assert ((int'(u_dut.fifo_count_r) + int'(u_dut.inflight_r)) <= OUT_DEPTH);
      assert (int'(u_dut.fifo_wr_ptr_r)
              == ((int'(u_dut.fifo_rd_ptr_r) + int'(u_dut.fifo_count_r)) % OUT_DEPTH));
      for (int j = 0; j < OUT_DEPTH; j++) begin
        fifo_index = 2'((int'(u_dut.fifo_rd_ptr_r) + j) % OUT_DEPTH);
        fifo_word  = u_dut.fifo_data_r[fifo_index];
        fifo_last  = u_dut.fifo_last_r[fifo_index];
        fifo_slot  = u_dut.fifo_slot_r[fifo_index];
        if (j < int'(u_dut.fifo_count_r)) begin
          assert (pend_col[j] < owed_n_r);
          assert (fifo_word == pend_data[j]);
          assert (fifo_last == pend_last[j]);
          assert (fifo_slot == pend_slot[j]);
        end
      end
      if (u_dut.inflight_r) begin
        assert (pend_col[u_dut.fifo_count_r] < owed_n_r);
        assert (u_dut.u_ram.b_rdata_r == pend_data[u_dut.fifo_count_r]);
        assert (u_dut.inflight_last_r == pend_last[u_dut.fifo_count_r]);
        assert (u_dut.inflight_slot_r == pend_slot[u_dut.fifo_count_r]);
      end

      // reader and the queued columns in RAM
      assert (next_col <= owed_n_r);
      assert (u_dut.q_count_r == (owed_n_r - next_col));
      if (u_dut.q_count_r == '0) begin
        assert (next_pos == '0);
        assert (u_dut.rd_word_r == '0);
      end else begin
        assert (u_dut.q_first_r == owed_slot_r[next_col[0]]);
        assert (u_dut.rd_word_r == next_pos);
      end
      for (int k = 0; k < 2; k++) begin
        if ((k < int'(owed_n_r)) && (k >= int'(next_col))) begin
          assert (u_dut.slot_count_r[owed_slot_r[k]] == owed_count_r[k]);
          for (int w = 0; w <= ECHO_MAX; w++) begin
            if (POS_W'(w) <= owed_count_r[k]) begin
              assert (u_dut.u_ram.mem_r[{owed_slot_r[k], 2'(w)}] ==
                      ((w == 0) ? header_tag(owed_id_r[k], owed_count_r[k]) :
                       echo_tag(owed_id_r[k], POS_W'(w))));
            end
          end
        end
      end
    end
  end

endmodule

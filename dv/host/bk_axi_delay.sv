// ============================================================================
// bk_axi_delay.sv : AXI4 read data and write response delay line
// ============================================================================

// A latency of 0 passes the memory straight through. Bursts are matched to
// their addresses in order, because the cocotbext-axi memory answers in order.
// A change between 0 and a nonzero latency is applied only once no burst of
// that direction is open, because a burst counted in one mode and answered in
// the other would leave its response waiting for ever.
module bk_axi_delay #(
    parameter int DATA_W = 64,
    parameter int ID_W   = 1,
    parameter int DEPTH  = 64
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_cycle,
    input logic [15:0] i_read_latency,
    input logic [15:0] i_write_latency,

    // manager handshakes that start the count
    input logic i_ar_fire,
    input logic i_wlast_fire,

    // subordinate side
    input logic              i_sub_rvalid,
    input logic              i_sub_rtake,
    input logic [  ID_W-1:0] i_sub_rid,
    input logic [DATA_W-1:0] i_sub_rdata,
    input logic [       1:0] i_sub_rresp,
    input logic              i_sub_rlast,
    input logic              i_sub_bvalid,
    input logic              i_sub_btake,
    input logic [  ID_W-1:0] i_sub_bid,
    input logic [       1:0] i_sub_bresp,

    // manager side
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [  ID_W-1:0] o_bid,
    output logic [       1:0] o_bresp,

    output logic        o_overflow,
    output logic [15:0] o_pending
);

  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int R_W = ID_W + DATA_W + 2 + 1;
  localparam int B_W = ID_W + 2;

  // ==========================================================================
  // Mode per direction
  // ==========================================================================

  logic        read_delayed_r;
  logic        write_delayed_r;
  logic [15:0] reads_open_r;
  logic [15:0] writes_open_r;
  logic        read_done;
  logic        write_done;

  assign read_done  = o_rvalid && i_rready && o_rlast;
  assign write_done = o_bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_delayed_r <= i_read_latency != '0;
      write_delayed_r <= i_write_latency != '0;
      reads_open_r <= '0;
      writes_open_r <= '0;
    end else begin
      reads_open_r  <= reads_open_r + 16'(i_ar_fire) - 16'(read_done);
      writes_open_r <= writes_open_r + 16'(i_wlast_fire) - 16'(write_done);
      if (reads_open_r == '0 && !i_ar_fire) read_delayed_r <= i_read_latency != '0;
      if (writes_open_r == '0 && !i_wlast_fire) write_delayed_r <= i_write_latency != '0;
    end
  end

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic [31:0] ar_time[DEPTH];
  logic [31:0] w_time[DEPTH];
  logic [R_W-1:0] r_beat[DEPTH];
  logic [B_W-1:0] b_beat[DEPTH];

  logic [PTR_W-1:0] ar_wr_r;
  logic [PTR_W-1:0] ar_rd_r;
  logic [PTR_W-1:0] w_wr_r;
  logic [PTR_W-1:0] w_rd_r;
  logic [PTR_W-1:0] r_wr_r;
  logic [PTR_W-1:0] r_rd_r;
  logic [PTR_W-1:0] b_wr_r;
  logic [PTR_W-1:0] b_rd_r;

  logic [R_W-1:0] r_head;
  logic [B_W-1:0] b_head;
  logic [31:0] ar_head_time;
  logic [31:0] w_head_time;
  assign r_head       = r_beat[r_rd_r[PTR_W-2:0]];
  assign b_head       = b_beat[b_rd_r[PTR_W-2:0]];
  assign ar_head_time = ar_time[ar_rd_r[PTR_W-2:0]];
  assign w_head_time  = w_time[w_rd_r[PTR_W-2:0]];

  // ==========================================================================
  // Release
  // ==========================================================================

  // A beat loaded at cycle t is sampled by the manager at the edge that ends
  // cycle t + 1, hence the one cycle taken off the latency.
  logic r_out_r;
  logic b_out_r;
  logic [R_W-1:0] r_out_data_r;
  logic [B_W-1:0] b_out_data_r;
  logic r_free;
  logic b_free;
  logic r_load;
  logic b_load;

  assign r_free = !r_out_r || i_rready;
  assign b_free = !b_out_r || i_bready;
  assign r_load = r_free && r_wr_r != r_rd_r && ar_wr_r != ar_rd_r
               && i_cycle + 32'd1 >= ar_head_time + {16'd0, i_read_latency};
  assign b_load = b_free && b_wr_r != b_rd_r && w_wr_r != w_rd_r
               && i_cycle + 32'd1 >= w_head_time + {16'd0, i_write_latency};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wr_r      <= '0;
      ar_rd_r      <= '0;
      w_wr_r       <= '0;
      w_rd_r       <= '0;
      r_wr_r       <= '0;
      r_rd_r       <= '0;
      b_wr_r       <= '0;
      b_rd_r       <= '0;
      r_out_r      <= 1'b0;
      b_out_r      <= 1'b0;
      r_out_data_r <= '0;
      b_out_data_r <= '0;
    end else begin
      // arrivals
      if (read_delayed_r && i_ar_fire) begin
        ar_time[ar_wr_r[PTR_W-2:0]] <= i_cycle;
        ar_wr_r                     <= ar_wr_r + PTR_W'(1);
      end
      if (write_delayed_r && i_wlast_fire) begin
        w_time[w_wr_r[PTR_W-2:0]] <= i_cycle;
        w_wr_r                    <= w_wr_r + PTR_W'(1);
      end
      if (read_delayed_r && i_sub_rtake) begin
        r_beat[r_wr_r[PTR_W-2:0]] <= {i_sub_rid, i_sub_rdata, i_sub_rresp, i_sub_rlast};
        r_wr_r                    <= r_wr_r + PTR_W'(1);
      end
      if (write_delayed_r && i_sub_btake) begin
        b_beat[b_wr_r[PTR_W-2:0]] <= {i_sub_bid, i_sub_bresp};
        b_wr_r                    <= b_wr_r + PTR_W'(1);
      end

      // read data out
      if (r_load) begin
        r_out_r      <= 1'b1;
        r_out_data_r <= r_head;
        r_rd_r       <= r_rd_r + PTR_W'(1);
        if (r_head[0]) ar_rd_r <= ar_rd_r + PTR_W'(1);
      end else if (r_free) begin
        r_out_r <= 1'b0;
      end

      // write responses out
      if (b_load) begin
        b_out_r      <= 1'b1;
        b_out_data_r <= b_head;
        b_rd_r       <= b_rd_r + PTR_W'(1);
        w_rd_r       <= w_rd_r + PTR_W'(1);
      end else if (b_free) begin
        b_out_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    if (read_delayed_r) begin
      o_rvalid = r_out_r;
      {o_rid, o_rdata, o_rresp, o_rlast} = r_out_data_r;
    end else begin
      o_rvalid = i_sub_rvalid;
      o_rid    = i_sub_rid;
      o_rdata  = i_sub_rdata;
      o_rresp  = i_sub_rresp;
      o_rlast  = i_sub_rlast;
    end
    if (write_delayed_r) begin
      o_bvalid = b_out_r;
      {o_bid, o_bresp} = b_out_data_r;
    end else begin
      o_bvalid = i_sub_bvalid;
      o_bid    = i_sub_bid;
      o_bresp  = i_sub_bresp;
    end
  end

  // level of every queue and the held beats, for the end-of-test check
  logic [PTR_W-1:0] ar_level;
  logic [PTR_W-1:0] w_level;
  logic [PTR_W-1:0] r_level;
  logic [PTR_W-1:0] b_level;
  assign ar_level  = ar_wr_r - ar_rd_r;
  assign w_level   = w_wr_r - w_rd_r;
  assign r_level   = r_wr_r - r_rd_r;
  assign b_level   = b_wr_r - b_rd_r;
  assign o_pending = 16'(r_level) + 16'(b_level) + 16'(r_out_r) + 16'(b_out_r);

  // a queue pushed while full, sticky until reset
  logic overflow_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
    end else if (ar_level == PTR_W'(DEPTH) || w_level == PTR_W'(DEPTH) || r_level == PTR_W'(DEPTH)
                 || b_level == PTR_W'(DEPTH)) begin
      overflow_r <= 1'b1;
    end
  end
  assign o_overflow = overflow_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_response_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_level <= w_level);
  a_read_has_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_level != '0 |-> ar_level != '0);

endmodule

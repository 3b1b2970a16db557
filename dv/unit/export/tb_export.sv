// ============================================================================
// tb_export.sv : export buffer, export ring and AXI4 port
// ============================================================================

module tb_export
  import bk_pkg::*;
  import bk_dma_pkg::*;
#(
    parameter int NUM_CH = 32
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int RESET_CYCLES = 16;
  localparam int BEAT_W = 98;  // rd_beat_t as the monitor layout gives it
  localparam int JOB_W = 38;
  localparam int EXP_BEATS = 416;
  localparam int ENTRY_PAIRS = 16;
  localparam int REF_PAIRS = 32;
  localparam int ZOOM_PAIRS = 48;
  localparam logic [1:0] KIND_REF = 2'd0;
  localparam logic [1:0] KIND_COARSE = 2'd1;
  localparam logic [1:0] KIND_ZOOM = 2'd2;
  localparam logic [1:0] SEG_SPAN = 2'd0;
  localparam logic [1:0] SEG_GATE = 2'd1;
  localparam logic [1:0] SEG_BINS = 2'd2;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic [4:0] reset_count_r;

  initial begin
    clk = 1'b0;
    forever #7.8125 clk = ~clk;
  end

  initial begin
    reset_count_r = '0;
    rst_n         = 1'b0;
  end

  always @(posedge clk) begin
    if (reset_count_r != RESET_CYCLES[4:0]) begin
      reset_count_r <= reset_count_r + 5'd1;
      rst_n         <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  logic [31:0] cycle_count_r;
  initial cycle_count_r = '0;
  always @(posedge clk) cycle_count_r <= cycle_count_r + 32'd1;

  // ==========================================================================
  // Settings deposited by cocotb
  // ==========================================================================

  logic [          15:0] read_latency;
  logic [          15:0] write_latency;
  logic [          31:0] play_seed;
  logic [          15:0] play_columns;
  logic [          31:0] play_period;
  logic [          15:0] play_seq_base;
  logic                  play_start;

  // DMA register bus, one request per cycle
  logic                  reg_req;
  logic                  reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [          31:0] reg_wdata;
  logic [          31:0] reg_rdata;
  logic                  reg_err;

  initial begin
    read_latency  = '0;
    write_latency = '0;
    play_seed     = '0;
    play_columns  = '0;
    play_period   = '0;
    play_seq_base = '0;
    play_start    = 1'b0;
    reg_req       = 1'b0;
    reg_write     = 1'b0;
    reg_addr      = '0;
    reg_wdata     = '0;
    rec_tvalid    = 1'b0;
    rec_tdata     = '0;
    rec_tlast     = 1'b0;
  end

  // ==========================================================================
  // Bank-read player
  // ==========================================================================

  // Counts come from a hash of the seed, column, channel, segment and pair,
  // which the Python side computes again for the expected beats.
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  typedef enum logic [2:0] {
    PLAY_IDLE,
    PLAY_REF,
    PLAY_ZOOM,
    PLAY_COARSE,
    PLAY_GAP
  } play_state_e;

  play_state_e        play_state_r;
  logic        [15:0] play_col_r;
  logic        [ 4:0] play_ch_r;
  logic        [ 9:0] play_index_r;
  logic        [31:0] play_cycle_r;
  logic               play_done_r;

  // position of a coarse beat within its job
  logic        [ 1:0] coarse_seg;
  logic        [ 8:0] coarse_pair;

  always_comb begin
    if (play_index_r < 10'(ENTRY_PAIRS)) begin
      coarse_seg  = SEG_SPAN;
      coarse_pair = 9'(play_index_r);
    end else if (play_index_r < 10'(2 * ENTRY_PAIRS)) begin
      coarse_seg  = SEG_GATE;
      coarse_pair = 9'(play_index_r - 10'(ENTRY_PAIRS));
    end else begin
      coarse_seg  = SEG_BINS;
      coarse_pair = 9'(play_index_r - 10'(2 * ENTRY_PAIRS));
    end
  end

  // beat fields
  logic     [       1:0] beat_kind;
  logic     [       4:0] beat_ch;
  logic     [       1:0] beat_seg;
  logic     [       8:0] beat_pair;
  logic                  beat_last;
  logic     [      15:0] beat_col;
  logic     [      31:0] beat_key;
  logic     [      31:0] beat_hash0;
  logic     [      31:0] beat_hash1;
  logic     [ JOB_W-1:0] beat_job;
  logic     [BEAT_W-1:0] beat_bits;
  logic                  tap_valid;
  rd_beat_t              tap_beat;

  always_comb begin
    beat_col  = play_col_r;
    beat_kind = KIND_COARSE;
    beat_ch   = play_ch_r;
    beat_seg  = coarse_seg;
    beat_pair = coarse_pair;
    beat_last = play_index_r == 10'(EXP_BEATS - 1);
    tap_valid = 1'b0;
    case (play_state_r)
      PLAY_REF: begin
        beat_kind = KIND_REF;
        beat_ch   = '0;
        beat_seg  = SEG_BINS;
        beat_pair = 9'(play_index_r);
        beat_last = play_index_r == 10'(REF_PAIRS - 1);
        tap_valid = 1'b1;
      end
      PLAY_ZOOM: begin
        beat_kind = KIND_ZOOM;
        beat_ch   = '0;
        beat_seg  = SEG_BINS;
        beat_pair = 9'(play_index_r);
        beat_last = play_index_r == 10'(ZOOM_PAIRS - 1);
        tap_valid = 1'b1;
      end
      PLAY_COARSE: tap_valid = 1'b1;
      default: ;
    endcase

    beat_key = play_seed ^ {beat_col[7:0], beat_ch, beat_seg, beat_pair, 6'd0, beat_kind};
    beat_hash0 = mix(beat_key);
    beat_hash1 = mix(beat_hash0);

    // kind, ch, ctx, drop, no_ref, overrun, col_first, col_last, per_last,
    // bank, col_addr, col_seq
    beat_job = {
      beat_kind,
      beat_ch,
      beat_col[1:0],
      1'b0,
      1'b0,
      1'b0,
      beat_kind != KIND_REF && beat_ch == 5'd0,
      beat_kind != KIND_REF && beat_ch == 5'(NUM_CH - 1),
      beat_kind == KIND_COARSE && beat_ch == 5'(NUM_CH - 1),
      beat_col[0],
      6'(beat_col * 16'd5 + 16'd3),
      play_seq_base + beat_col
    };

    // seg, pair, hist odd and even, trunc odd and even, last
    beat_bits = {
      beat_job,
      beat_seg,
      beat_pair,
      (beat_seg == SEG_BINS) ? beat_hash1[23:12] : 12'd0,
      (beat_seg == SEG_BINS) ? beat_hash1[11:0] : 12'd0,
      beat_hash0[23:12],
      beat_hash0[11:0],
      beat_last
    };
    tap_beat = rd_beat_t'(beat_bits);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      play_state_r <= PLAY_IDLE;
      play_col_r   <= '0;
      play_ch_r    <= '0;
      play_index_r <= '0;
      play_cycle_r <= '0;
      play_done_r  <= 1'b0;
    end else begin
      play_cycle_r <= play_cycle_r + 32'd1;
      play_index_r <= play_index_r + 10'd1;
      case (play_state_r)
        PLAY_IDLE: begin
          play_index_r <= '0;
          if (play_start && !play_done_r) begin
            play_state_r <= PLAY_REF;
            play_cycle_r <= '0;
          end
        end
        PLAY_REF: begin
          if (play_index_r == 10'(REF_PAIRS - 1)) begin
            play_state_r <= PLAY_ZOOM;
            play_index_r <= '0;
          end
        end
        PLAY_ZOOM: begin
          if (play_index_r == 10'(ZOOM_PAIRS - 1)) begin
            play_state_r <= PLAY_COARSE;
            play_index_r <= '0;
            play_ch_r    <= '0;
          end
        end
        PLAY_COARSE: begin
          if (play_index_r == 10'(EXP_BEATS - 1)) begin
            play_index_r <= '0;
            play_ch_r    <= play_ch_r + 5'd1;
            if (play_ch_r == 5'(NUM_CH - 1)) play_state_r <= PLAY_GAP;
          end
        end
        PLAY_GAP: begin
          play_index_r <= '0;
          if (play_cycle_r + 32'd1 >= play_period) begin
            play_cycle_r <= '0;
            play_col_r   <= play_col_r + 16'd1;
            if (play_col_r + 16'd1 == play_columns) begin
              play_state_r <= PLAY_IDLE;
              play_done_r  <= 1'b1;
            end else begin
              play_state_r <= PLAY_REF;
            end
          end
        end
        default: play_state_r <= PLAY_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Ring events and record stream
  // ==========================================================================

  logic        dma_irq;
  logic        rec_tvalid;
  logic        rec_tready;
  logic [63:0] rec_tdata;
  logic        rec_tlast;
  logic        refused;
  logic        src_valid;
  logic        ring_busy;
  logic        ring_head_adv;
  logic        ring_done;
  logic        ring_err;

  assign refused       = u_dma.exp_refused;
  assign src_valid     = u_dma.src_valid[RING_EXP];
  assign ring_busy     = u_dma.busy[RING_EXP];
  assign ring_head_adv = u_dma.head_adv[RING_EXP];
  assign ring_done     = u_dma.done[RING_EXP];
  assign ring_err      = u_dma.err[RING_EXP];

  // ==========================================================================
  // DMA, host memory in cocotb
  // ==========================================================================

  logic [  AXI_ID_W-1:0] mst_awid;
  logic [AXI_ADDR_W-1:0] mst_awaddr;
  logic [           7:0] mst_awlen;
  logic [           2:0] mst_awsize;
  logic [           1:0] mst_awburst;
  logic                  mst_awlock;
  logic [           3:0] mst_awcache;
  logic [           2:0] mst_awprot;
  logic                  mst_awvalid;
  logic [AXI_DATA_W-1:0] mst_wdata;
  logic [AXI_STRB_W-1:0] mst_wstrb;
  logic                  mst_wlast;
  logic                  mst_wvalid;
  logic                  mst_bready;
  logic [  AXI_ID_W-1:0] mst_arid;
  logic [AXI_ADDR_W-1:0] mst_araddr;
  logic [           7:0] mst_arlen;
  logic [           2:0] mst_arsize;
  logic [           1:0] mst_arburst;
  logic                  mst_arlock;
  logic [           3:0] mst_arcache;
  logic [           2:0] mst_arprot;
  logic                  mst_arvalid;
  logic                  mst_rready;

  // memory agent side
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic                  axi_awlock;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [  AXI_ID_W-1:0] axi_bid;
  logic [           1:0] axi_bresp;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [           7:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic                  axi_arlock;
  logic [           3:0] axi_arcache;
  logic [           2:0] axi_arprot;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [  AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [           1:0] axi_rresp;
  logic                  axi_rlast;
  logic                  axi_rvalid;
  logic                  axi_rready;

  // after the delay line
  logic                  lat_rvalid;
  logic [  AXI_ID_W-1:0] lat_rid;
  logic [AXI_DATA_W-1:0] lat_rdata;
  logic [           1:0] lat_rresp;
  logic                  lat_rlast;
  logic                  lat_bvalid;
  logic [  AXI_ID_W-1:0] lat_bid;
  logic [           1:0] lat_bresp;
  logic [          15:0] lat_pending;
  logic                  lat_overflow;

  bk_dma #(
      .NUM_CH(NUM_CH)
  ) u_dma (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_reg_req    (reg_req),
      .i_reg_write  (reg_write),
      .i_reg_addr   (reg_addr),
      .i_reg_wdata  (reg_wdata),
      .i_reg_strb   (4'hF),
      .o_reg_rdata  (reg_rdata),
      .o_reg_err    (reg_err),
      .i_rec_tvalid (rec_tvalid),
      .o_rec_tready (rec_tready),
      .i_rec_tdata  (rec_tdata),
      .i_rec_tlast  (rec_tlast),
      .i_tap_valid  (tap_valid),
      .i_tap_beat   (tap_beat),
      .o_axi_awid   (mst_awid),
      .o_axi_awaddr (mst_awaddr),
      .o_axi_awlen  (mst_awlen),
      .o_axi_awsize (mst_awsize),
      .o_axi_awburst(mst_awburst),
      .o_axi_awlock (mst_awlock),
      .o_axi_awcache(mst_awcache),
      .o_axi_awprot (mst_awprot),
      .o_axi_awvalid(mst_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata  (mst_wdata),
      .o_axi_wstrb  (mst_wstrb),
      .o_axi_wlast  (mst_wlast),
      .o_axi_wvalid (mst_wvalid),
      .i_axi_wready (axi_wready),
      .i_axi_bid    (lat_bid),
      .i_axi_bresp  (lat_bresp),
      .i_axi_bvalid (lat_bvalid),
      .o_axi_bready (mst_bready),
      .o_axi_arid   (mst_arid),
      .o_axi_araddr (mst_araddr),
      .o_axi_arlen  (mst_arlen),
      .o_axi_arsize (mst_arsize),
      .o_axi_arburst(mst_arburst),
      .o_axi_arlock (mst_arlock),
      .o_axi_arcache(mst_arcache),
      .o_axi_arprot (mst_arprot),
      .o_axi_arvalid(mst_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid    (lat_rid),
      .i_axi_rdata  (lat_rdata),
      .i_axi_rresp  (lat_rresp),
      .i_axi_rlast  (lat_rlast),
      .i_axi_rvalid (lat_rvalid),
      .o_axi_rready (mst_rready),
      .o_irq        (dma_irq)
  );

  bk_axi_delay #(
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) u_delay (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cycle        (cycle_count_r),
      .i_read_latency (read_latency),
      .i_write_latency(write_latency),
      .i_ar_fire      (mst_arvalid && axi_arready),
      .i_wlast_fire   (mst_wvalid && mst_wlast && axi_wready),
      .i_sub_rvalid   (axi_rvalid),
      .i_sub_rtake    (axi_rvalid && mst_rready),
      .i_sub_rid      (axi_rid),
      .i_sub_rdata    (axi_rdata),
      .i_sub_rresp    (axi_rresp),
      .i_sub_rlast    (axi_rlast),
      .i_sub_bvalid   (axi_bvalid),
      .i_sub_btake    (axi_bvalid && mst_bready),
      .i_sub_bid      (axi_bid),
      .i_sub_bresp    (axi_bresp),
      .o_rvalid       (lat_rvalid),
      .i_rready       (mst_rready),
      .o_rid          (lat_rid),
      .o_rdata        (lat_rdata),
      .o_rresp        (lat_rresp),
      .o_rlast        (lat_rlast),
      .o_bvalid       (lat_bvalid),
      .i_bready       (mst_bready),
      .o_bid          (lat_bid),
      .o_bresp        (lat_bresp),
      .o_overflow     (lat_overflow),
      .o_pending      (lat_pending)
  );

  // The cocotb memory reads signals after the clock edge has been evaluated,
  // so it is shown the manager outputs from before the edge.
  always @(posedge clk) begin
    axi_awid    <= mst_awid;
    axi_awaddr  <= mst_awaddr;
    axi_awlen   <= mst_awlen;
    axi_awsize  <= mst_awsize;
    axi_awburst <= mst_awburst;
    axi_awlock  <= mst_awlock;
    axi_awcache <= mst_awcache;
    axi_awprot  <= mst_awprot;
    axi_awvalid <= mst_awvalid;
    axi_wdata   <= mst_wdata;
    axi_wstrb   <= mst_wstrb;
    axi_wlast   <= mst_wlast;
    axi_wvalid  <= mst_wvalid;
    axi_bready  <= mst_bready;
    axi_arid    <= mst_arid;
    axi_araddr  <= mst_araddr;
    axi_arlen   <= mst_arlen;
    axi_arsize  <= mst_arsize;
    axi_arburst <= mst_arburst;
    axi_arlock  <= mst_arlock;
    axi_arcache <= mst_arcache;
    axi_arprot  <= mst_arprot;
    axi_arvalid <= mst_arvalid;
    axi_rready  <= mst_rready;
  end

  // ==========================================================================
  // Counters and sticky checks
  // ==========================================================================

  logic [15:0] refused_count_r;
  logic [15:0] advanced_r;
  logic [15:0] done_count_r;
  logic [15:0] err_count_r;
  logic [15:0] coarse_jobs_r;
  logic        bus_fault_r;
  logic [31:0] bus_fault_cycle_r;
  logic [12:0] aw_end;
  logic        bus_fault_now;

  assign aw_end = {1'b0, mst_awaddr[11:0]} + ({5'd0, mst_awlen} + 13'd1) * 13'd8;
  assign bus_fault_now = (mst_awvalid && (mst_awlen > 8'd15 || aw_end > 13'd4096
                                          || mst_awaddr[2:0] != 3'd0))
                      || (mst_wvalid && mst_wstrb != 8'hFF) || lat_overflow;

  always @(posedge clk) begin
    if (!rst_n) begin
      advanced_r        <= '0;
      refused_count_r   <= '0;
      done_count_r      <= '0;
      err_count_r       <= '0;
      coarse_jobs_r     <= '0;
      bus_fault_r       <= 1'b0;
      bus_fault_cycle_r <= '0;
    end else begin
      if (ring_head_adv) advanced_r <= advanced_r + 16'd1;
      if (ring_err) err_count_r <= err_count_r + 16'd1;
      if (refused) refused_count_r <= refused_count_r + 16'd1;
      if (ring_done) done_count_r <= done_count_r + 16'd1;
      if (tap_valid && beat_kind == KIND_COARSE && play_index_r == '0) begin
        coarse_jobs_r <= coarse_jobs_r + 16'd1;
      end
      if (bus_fault_now && !bus_fault_r) begin
        bus_fault_r       <= 1'b1;
        bus_fault_cycle_r <= cycle_count_r;
      end
    end
  end

  initial begin
    assert ($bits(rd_beat_t) == BEAT_W)
    else $fatal(1, "rd_beat_t is %0d bits, the player packs %0d", $bits(rd_beat_t), BEAT_W);
  end

endmodule

// ============================================================================
// tb_dma.sv : DMA rings and export against a slow memory
// ============================================================================

module tb_dma
  import bk_pkg::*;
  import bk_dma_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // register bus
    input  logic        i_reg_req,
    input  logic        i_reg_write,
    input  logic [11:0] i_reg_addr,
    input  logic [31:0] i_reg_wdata,
    output logic [31:0] o_reg_rdata,
    output logic        o_reg_err,
    output logic        o_irq,

    // coarse pass of one column, every channel back to back
    input  logic        i_col_go,
    input  logic [ 5:0] i_col_addr,
    input  logic [15:0] i_col_seq,
    output logic        o_col_busy,

    // memory latencies in cycles
    input logic [9:0] i_read_lat,
    input logic [9:0] i_resp_lat,

    // memory back door
    input  logic        i_mem_we,
    input  logic [31:0] i_mem_addr,
    input  logic [63:0] i_mem_wdata,
    output logic [63:0] o_mem_rdata,
    output logic        o_mem_known,

    // measurements
    output logic [31:0] o_cycle,
    output logic [31:0] o_first_tap,
    output logic [31:0] o_last_tap,
    output logic [31:0] o_last_done,
    output logic [31:0] o_writes,
    output logic [31:0] o_bad_writes
);

  localparam int LAT_W = 10;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                                        tap_valid;
  rd_beat_t                                    tap_beat;

  logic      [ NUM_RINGS-1:0]                  run;
  logic      [ NUM_RINGS-1:0]                  halted;
  logic      [ NUM_RINGS-1:0][ RING_IDX_W-1:0] owned;
  logic      [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] ahead;
  logic      [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] claimed;
  logic      [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] desc_addr;
  logic      [    NUM_CH-1:0]                  exp_mask;
  logic      [ NUM_RINGS-1:0]                  busy;
  logic      [ NUM_RINGS-1:0]                  head_adv;
  logic      [ NUM_RINGS-1:0]                  done;
  logic      [ NUM_RINGS-1:0][            1:0] drops;
  logic      [ NUM_RINGS-1:0]                  err;
  err_src_e  [ NUM_RINGS-1:0]                  err_src;
  logic      [ NUM_RINGS-1:0][            1:0] err_resp;
  logic                                        exp_refused;

  logic      [ NUM_RINGS-1:0]                  src_valid;
  logic      [ NUM_RINGS-1:0][ AXI_DATA_W-1:0] src_data;
  logic      [ NUM_RINGS-1:0]                  src_ready;
  logic      [ NUM_RINGS-1:0][JOB_BEATS_W-1:0] job_beats;
  job_info_t [ NUM_RINGS-1:0]                  job_info;
  logic      [ NUM_RINGS-1:0]                  job_start;
  logic      [ NUM_RINGS-1:0]                  job_waiting;

  logic      [ NUM_RINGS-1:0]                  ar_valid;
  logic      [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] ar_addr;
  logic      [ NUM_RINGS-1:0]                  ar_ready;
  logic      [ NUM_RINGS-1:0]                  r_valid;
  logic      [AXI_DATA_W-1:0]                  r_data;
  logic      [           1:0]                  r_resp;
  logic                                        r_last;
  logic      [ NUM_RINGS-1:0]                  aw_valid;
  logic      [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] aw_addr;
  logic      [ NUM_RINGS-1:0][BURST_LEN_W-1:0] aw_len;
  logic      [ NUM_RINGS-1:0]                  aw_ready;
  logic      [ NUM_RINGS-1:0]                  w_valid;
  logic      [ NUM_RINGS-1:0][ AXI_DATA_W-1:0] w_data;
  logic      [ NUM_RINGS-1:0]                  w_last;
  logic      [ NUM_RINGS-1:0]                  w_ready;
  logic      [ NUM_RINGS-1:0]                  b_valid;
  logic      [           1:0]                  b_resp;

  logic      [  AXI_ID_W-1:0]                  awid;
  logic      [AXI_ADDR_W-1:0]                  awaddr;
  logic      [           7:0]                  awlen;
  logic      [           2:0]                  awsize;
  logic      [           1:0]                  awburst;
  logic                                        awlock;
  logic      [           3:0]                  awcache;
  logic      [           2:0]                  awprot;
  logic                                        awvalid;
  logic      [AXI_DATA_W-1:0]                  wdata;
  logic      [AXI_STRB_W-1:0]                  wstrb;
  logic                                        wlast;
  logic                                        wvalid;
  logic      [  AXI_ID_W-1:0]                  bid;
  logic      [           1:0]                  bresp;
  logic                                        bvalid;
  logic                                        bready;
  logic      [  AXI_ID_W-1:0]                  arid;
  logic      [AXI_ADDR_W-1:0]                  araddr;
  logic      [           7:0]                  arlen;
  logic      [           2:0]                  arsize;
  logic      [           1:0]                  arburst;
  logic                                        arlock;
  logic      [           3:0]                  arcache;
  logic      [           2:0]                  arprot;
  logic                                        arvalid;
  logic      [  AXI_ID_W-1:0]                  rid;
  logic      [AXI_DATA_W-1:0]                  rdata;
  logic      [           1:0]                  rresp;
  logic                                        rlast;
  logic                                        rvalid;
  logic                                        rready;

  bk_dma_regs #(
      .NUM_CH(NUM_CH)
  ) u_dma_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg_req    (i_reg_req),
      .i_reg_write  (i_reg_write),
      .i_reg_addr   (i_reg_addr),
      .i_reg_wdata  (i_reg_wdata),
      .i_reg_strb   (4'hF),
      .o_reg_rdata  (o_reg_rdata),
      .o_reg_err    (o_reg_err),
      .o_irq        (o_irq),
      .o_run        (run),
      .o_halted     (halted),
      .o_owned      (owned),
      .i_ahead      (ahead),
      .i_claimed    (claimed),
      .o_desc_addr  (desc_addr),
      .o_exp_mask   (exp_mask),
      .i_busy       (busy),
      .i_head_adv   (head_adv),
      .i_done       (done),
      .i_drops      (drops),
      .i_err        (err),
      .i_err_src    (err_src),
      .i_err_resp   (err_resp),
      .i_exp_refused(exp_refused)
  );

  // record ring idle
  assign src_valid[RING_REC]   = 1'b0;
  assign src_data[RING_REC]    = '0;
  assign job_beats[RING_REC]   = JOB_BEATS_W'(1);
  assign job_info[RING_REC]    = '0;
  assign job_waiting[RING_REC] = 1'b0;

  bk_export #(
      .NUM_CH(NUM_CH)
  ) u_export (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tap_valid  (tap_valid),
      .i_tap_beat   (tap_beat),
      .i_mask       (exp_mask),
      .i_run        (run[RING_EXP]),
      .i_halted     (halted[RING_EXP]),
      .i_owned      (owned[RING_EXP]),
      .o_refused    (exp_refused),
      .o_src_valid  (src_valid[RING_EXP]),
      .o_src_data   (src_data[RING_EXP]),
      .i_src_ready  (src_ready[RING_EXP]),
      .o_job_info   (job_info[RING_EXP]),
      .o_job_waiting(job_waiting[RING_EXP]),
      .i_job_start  (job_start[RING_EXP]),
      .i_claimed    (claimed[RING_EXP])
  );

  assign job_beats[RING_EXP] = JOB_BEATS_W'(EXP_BEATS);

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    bk_dma_ring #(
        .KIND(1'(r))
    ) u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_src_valid  (src_valid[r]),
        .i_src_data   (src_data[r]),
        .o_src_ready  (src_ready[r]),
        .i_job_beats  (job_beats[r]),
        .i_job_info   (job_info[r]),
        .i_job_waiting(job_waiting[r]),
        .o_job_start  (job_start[r]),
        .i_run        (run[r]),
        .i_halted     (halted[r]),
        .i_owned      (owned[r]),
        .i_desc_addr  (desc_addr[r]),
        .o_ahead      (ahead[r]),
        .o_claimed    (claimed[r]),
        .o_busy       (busy[r]),
        .o_head_adv   (head_adv[r]),
        .o_done       (done[r]),
        .o_drops      (drops[r]),
        .o_err        (err[r]),
        .o_err_src    (err_src[r]),
        .o_err_resp   (err_resp[r]),
        .o_ar_valid   (ar_valid[r]),
        .o_ar_addr    (ar_addr[r]),
        .i_ar_ready   (ar_ready[r]),
        .i_r_valid    (r_valid[r]),
        .i_r_data     (r_data),
        .i_r_resp     (r_resp),
        .i_r_last     (r_last),
        .o_aw_valid   (aw_valid[r]),
        .o_aw_addr    (aw_addr[r]),
        .o_aw_len     (aw_len[r]),
        .i_aw_ready   (aw_ready[r]),
        .o_w_valid    (w_valid[r]),
        .o_w_data     (w_data[r]),
        .o_w_last     (w_last[r]),
        .i_w_ready    (w_ready[r]),
        .i_b_valid    (b_valid[r]),
        .i_b_resp     (b_resp)
    );
  end

  bk_dma_axi u_axi (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ar_valid(ar_valid),
      .i_ar_addr (ar_addr),
      .o_ar_ready(ar_ready),
      .o_r_valid (r_valid),
      .o_r_data  (r_data),
      .o_r_resp  (r_resp),
      .o_r_last  (r_last),
      .i_aw_valid(aw_valid),
      .i_aw_addr (aw_addr),
      .i_aw_len  (aw_len),
      .o_aw_ready(aw_ready),
      .i_w_valid (w_valid),
      .i_w_data  (w_data),
      .i_w_last  (w_last),
      .o_w_ready (w_ready),
      .o_b_valid (b_valid),
      .o_b_resp  (b_resp),
      .o_awid    (awid),
      .o_awaddr  (awaddr),
      .o_awlen   (awlen),
      .o_awsize  (awsize),
      .o_awburst (awburst),
      .o_awlock  (awlock),
      .o_awcache (awcache),
      .o_awprot  (awprot),
      .o_awvalid (awvalid),
      .i_awready (1'b1),
      .o_wdata   (wdata),
      .o_wstrb   (wstrb),
      .o_wlast   (wlast),
      .o_wvalid  (wvalid),
      .i_wready  (1'b1),
      .i_bid     (bid),
      .i_bresp   (bresp),
      .i_bvalid  (bvalid),
      .o_bready  (bready),
      .o_arid    (arid),
      .o_araddr  (araddr),
      .o_arlen   (arlen),
      .o_arsize  (arsize),
      .o_arburst (arburst),
      .o_arlock  (arlock),
      .o_arcache (arcache),
      .o_arprot  (arprot),
      .o_arvalid (arvalid),
      .i_arready (1'b1),
      .i_rid     (rid),
      .i_rdata   (rdata),
      .i_rresp   (rresp),
      .i_rlast   (rlast),
      .i_rvalid  (rvalid),
      .o_rready  (rready)
  );

  // ==========================================================================
  // Column generator
  // ==========================================================================

  logic [CH_W-1:0] gen_ch_r;
  logic [     8:0] gen_beat_r;
  logic            gen_on_r;
  logic [     5:0] gen_col_r;
  logic [    15:0] gen_seq_r;
  logic [    15:0] gen_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_on_r   <= 1'b0;
      gen_ch_r   <= '0;
      gen_beat_r <= '0;
    end else if (i_col_go && !gen_on_r) begin
      gen_on_r   <= 1'b1;
      gen_ch_r   <= '0;
      gen_beat_r <= '0;
      gen_col_r  <= i_col_addr;
      gen_seq_r  <= i_col_seq;
    end else if (gen_on_r) begin
      if (gen_beat_r == 9'(EXP_BEATS - 1)) begin
        gen_beat_r <= '0;
        gen_ch_r   <= gen_ch_r + 1'b1;
        if (gen_ch_r == CH_W'(NUM_CH - 1)) begin
          gen_on_r <= 1'b0;
        end
      end else begin
        gen_beat_r <= gen_beat_r + 1'b1;
      end
    end
  end

  // counts from the column, channel and beat, mirrored by the Python test
  assign gen_value = gen_seq_r * 16'd7 + 16'(gen_ch_r) * 16'd131 + 16'(gen_beat_r) * 16'd5 +
                     16'(gen_col_r);

  always_comb begin
    tap_valid             = gen_on_r;
    tap_beat              = '0;
    tap_beat.job.kind     = JOB_COARSE;
    tap_beat.job.ch       = gen_ch_r;
    tap_beat.job.col_addr = gen_col_r;
    tap_beat.job.col_seq  = gen_seq_r;
    if (gen_beat_r < 9'd16) begin
      tap_beat.seg  = SEG_SPAN_ENTRY;
      tap_beat.pair = PAIR_W'(gen_beat_r);
    end else if (gen_beat_r < 9'd32) begin
      tap_beat.seg  = SEG_GATE_ENTRY;
      tap_beat.pair = PAIR_W'(gen_beat_r - 9'd16);
    end else begin
      tap_beat.seg     = SEG_BINS;
      tap_beat.pair    = PAIR_W'(gen_beat_r - 9'd32);
      tap_beat.hist[0] = gen_value[11:0];
      tap_beat.hist[1] = gen_value[15:4];
    end
    tap_beat.trunc[0] = gen_value[13:2];
    tap_beat.trunc[1] = ~gen_value[11:0];
    tap_beat.last     = (gen_beat_r == 9'(EXP_BEATS - 1));
  end

  assign o_col_busy = gen_on_r;

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Every address and data beat is taken at once. Read data and write
  // responses come back in order after the set latencies.
  logic [63:0] mem     [logic [31:0]];
  logic [31:0] cycle_r;

  typedef struct {
    logic [31:0]         addr;
    logic [AXI_ID_W-1:0] id;
    logic [31:0]         due;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [31:0]         due;
  } resp_t;

  read_t                reads        [$];
  resp_t                resps        [$];
  logic  [        31:0] w_addr_q     [$];
  logic  [        31:0] w_addr_r;
  logic  [         7:0] w_left_r;
  logic  [AXI_ID_W-1:0] w_id_q       [$];
  logic  [AXI_ID_W-1:0] w_id_r;
  logic                 w_open_r;
  logic                 r_second_r;
  logic  [        31:0] writes_r;
  logic  [        31:0] bad_writes_r;
  logic  [        31:0] first_tap_r;
  logic  [        31:0] last_tap_r;
  logic  [        31:0] last_done_r;
  logic                 seen_tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r      <= '0;
      bvalid       <= 1'b0;
      rvalid       <= 1'b0;
      r_second_r   <= 1'b0;
      w_open_r     <= 1'b0;
      writes_r     <= '0;
      bad_writes_r <= '0;
      seen_tap_r   <= 1'b0;
      first_tap_r  <= '0;
      last_tap_r   <= '0;
      last_done_r  <= '0;
      reads.delete();
      resps.delete();
      w_addr_q.delete();
      w_id_q.delete();
    end else begin
      cycle_r <= cycle_r + 1'b1;

      if (tap_valid) begin
        last_tap_r <= cycle_r;
        if (!seen_tap_r) begin
          first_tap_r <= cycle_r;
          seen_tap_r  <= 1'b1;
        end
      end
      if (done[RING_EXP]) begin
        last_done_r <= cycle_r;
      end

      if (awvalid) begin
        w_addr_q.push_back(awaddr);
        w_id_q.push_back(awid);
        if (awsize != AXI_SIZE_8B || awburst != AXI_INCR || awaddr[2:0] != 3'b000 ||
            ({1'b0, awaddr[11:0]} + {awlen, 3'b111} >= 13'h1000)) begin
          bad_writes_r <= bad_writes_r + 1'b1;
        end
      end

      // write data, the address of each beat from its burst
      if (wvalid) begin
        logic [31:0] beat_addr;
        logic [AXI_ID_W-1:0] beat_id;
        if (!w_open_r) begin
          beat_addr = w_addr_q.pop_front();
          beat_id   = w_id_q.pop_front();
        end else begin
          beat_addr = w_addr_r;
          beat_id   = w_id_r;
        end
        mem[beat_addr] = wdata;
        writes_r <= writes_r + 1'b1;
        w_addr_r <= beat_addr + 32'd8;
        w_id_r   <= beat_id;
        w_open_r <= !wlast;
        if (wlast) begin
          resps.push_back('{id: beat_id, due: cycle_r + 32'(i_resp_lat)});
        end
      end

      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && resps.size() > 0 && resps[0].due <= cycle_r) begin
        resp_t head;
        head = resps.pop_front();
        bvalid <= 1'b1;
        bid    <= head.id;
        bresp  <= RESP_OKAY;
      end

      if (arvalid) begin
        reads.push_back('{addr: araddr, id: arid, due: cycle_r + 32'(i_read_lat)});
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if ((!rvalid || rready) && reads.size() > 0 && reads[0].due <= cycle_r) begin
        rvalid <= 1'b1;
        rid <= reads[0].id;
        rresp <= RESP_OKAY;
        rdata <= mem.exists(
            reads[0].addr + (r_second_r ? 32'd8 : 32'd0)
        ) ? mem[reads[0].addr+(r_second_r?32'd8 : 32'd0)] : 64'd0;
        rlast <= r_second_r;
        r_second_r <= !r_second_r;
        if (r_second_r) begin
          void'(reads.pop_front());
        end
      end

      if (i_mem_we) begin
        mem[i_mem_addr] = i_mem_wdata;
      end
    end
  end

  assign o_mem_rdata  = mem.exists(i_mem_addr) ? mem[i_mem_addr] : 64'd0;
  assign o_mem_known  = mem.exists(i_mem_addr);
  assign o_cycle      = cycle_r;
  assign o_first_tap  = first_tap_r;
  assign o_last_tap   = last_tap_r;
  assign o_last_done  = last_done_r;
  assign o_writes     = writes_r;
  assign o_bad_writes = bad_writes_r;

  logic unused_tb;
  assign unused_tb = ^{awlock, awcache, awprot, wstrb, arlen, arsize, arburst, arlock, arcache,
                       arprot, head_adv[RING_REC], done[RING_REC]};

endmodule

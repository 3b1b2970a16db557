// ============================================================================
// bk_dma_regs.sv : DMA registers, ring indices and interrupts
// ============================================================================

module bk_dma_regs
  import bk_pkg::*;
  import bk_dma_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // register bus, addresses 0x300..0x3FF
    input  logic                  i_reg_req,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    input  logic [           3:0] i_reg_strb,
    output logic [          31:0] o_reg_rdata,
    output logic                  o_reg_err,

    output logic o_irq,

    // ring control
    output logic [NUM_RINGS-1:0]                 o_run,
    output logic [NUM_RINGS-1:0]                 o_halted,
    output logic [NUM_RINGS-1:0][RING_IDX_W-1:0] o_owned,
    input  logic [NUM_RINGS-1:0][ JOB_CNT_W-1:0] i_ahead,
    input  logic [NUM_RINGS-1:0][ JOB_CNT_W-1:0] i_claimed,
    output logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] o_desc_addr,
    output logic [   NUM_CH-1:0]                 o_exp_mask,

    // ring events
    input logic     [NUM_RINGS-1:0]      i_busy,
    input logic     [NUM_RINGS-1:0]      i_head_adv,
    input logic     [NUM_RINGS-1:0]      i_done,
    input logic     [NUM_RINGS-1:0][1:0] i_drops,
    input logic     [NUM_RINGS-1:0]      i_err,
    input err_src_e [NUM_RINGS-1:0]      i_err_src,
    input logic     [NUM_RINGS-1:0][1:0] i_err_resp,
    input logic                          i_exp_refused
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic     [NUM_RINGS-1:0]                 run_r;
  logic     [NUM_RINGS-1:0]                 halted_r;
  err_src_e [NUM_RINGS-1:0]                 err_src_r;
  logic     [NUM_RINGS-1:0][           1:0] err_resp_r;
  logic     [NUM_RINGS-1:0][          31:4] base_r;
  logic     [NUM_RINGS-1:0][RING_IDX_W-1:0] size_r;
  logic     [NUM_RINGS-1:0][RING_IDX_W-1:0] head_r;
  logic     [NUM_RINGS-1:0][RING_IDX_W-1:0] tail_r;
  logic     [NUM_RINGS-1:0][   CNT32_W-1:0] drops_r;
  logic     [NUM_RINGS-1:0][   CNT32_W-1:0] descs_r;
  logic     [DMA_IRQ_W-1:0]                 irq_raw_r;
  logic     [DMA_IRQ_W-1:0]                 irq_en_r;
  logic     [   NUM_CH-1:0]                 exp_mask_r;

  logic                                     page_ok;
  logic                                     is_ring;
  logic                                     ring_sel;
  logic     [          3:0]                 ring_ofs;
  logic                                     mapped;
  logic                                     wr;
  logic                                     rd;
  logic                                     wr_ok;
  logic     [         31:0]                 lanes;
  logic     [         31:0]                 rdata;
  logic     [         31:0]                 read_data_r;
  logic                                     addr_err_r;
  logic     [NUM_RINGS-1:0]                 ring_idle;
  logic     [NUM_RINGS-1:0]                 ring_wr;
  logic     [NUM_RINGS-1:0]                 restart;
  logic     [DMA_IRQ_W-1:0]                 irq_set;
  logic     [DMA_IRQ_W-1:0]                 irq_clear;
  logic     [         31:0]                 ctrl_word;
  logic     [         31:0]                 status_word;
  logic     [         31:0]                 mask_word;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  assign page_ok  = (i_reg_addr[11:8] == DMA_PAGE) && (i_reg_addr[1:0] == 2'b00);
  assign is_ring  = page_ok && (i_reg_addr[7:5] == 3'b001);
  assign ring_sel = i_reg_addr[4];
  assign ring_ofs = i_reg_addr[3:0];

  always_comb begin
    case (i_reg_addr)
      REG_DMA_CTRL, REG_DMA_STATUS, REG_DMA_IRQ_RAW, REG_DMA_IRQ_EN, REG_DMA_IRQ_STATUS,
      REG_REC_DROPS, REG_EXP_DROPS, REG_EXP_MASK, REG_REC_DESCS, REG_EXP_DESCS: begin
        mapped = 1'b1;
      end
      default: mapped = is_ring;
    endcase
  end

  assign wr    = i_reg_req & i_reg_write;
  assign rd    = i_reg_req & ~i_reg_write;
  assign wr_ok = wr & mapped;

  for (genvar b = 0; b < 4; b++) begin : g_lanes
    assign lanes[8*b+:8] = {8{i_reg_strb[b]}};
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  always_comb begin
    ctrl_word               = '0;
    ctrl_word[CTRL_REC_RUN] = run_r[RING_REC];
    ctrl_word[CTRL_EXP_RUN] = run_r[RING_EXP];

    mask_word               = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      mask_word[c] = exp_mask_r[c];
    end

    status_word        = '0;
    status_word[0]     = i_busy[RING_REC];
    status_word[1]     = halted_r[RING_REC];
    status_word[4:2]   = err_src_r[RING_REC];
    status_word[6:5]   = err_resp_r[RING_REC];
    status_word[8]     = i_busy[RING_EXP];
    status_word[9]     = halted_r[RING_EXP];
    status_word[12:10] = err_src_r[RING_EXP];
    status_word[14:13] = err_resp_r[RING_EXP];
  end

  always_comb begin
    rdata = '0;
    if (is_ring) begin
      case (ring_ofs)
        RING_BASE_OFS: rdata = {base_r[ring_sel], 4'h0};
        RING_SIZE_OFS: rdata = 32'(size_r[ring_sel]);
        RING_HEAD_OFS: rdata = 32'(head_r[ring_sel]);
        RING_TAIL_OFS: rdata = 32'(tail_r[ring_sel]);
        default:       rdata = '0;
      endcase
    end else begin
      case (i_reg_addr)
        REG_DMA_CTRL:       rdata = ctrl_word;
        REG_DMA_STATUS:     rdata = status_word;
        REG_DMA_IRQ_RAW:    rdata = 32'(irq_raw_r);
        REG_DMA_IRQ_EN:     rdata = 32'(irq_en_r);
        REG_DMA_IRQ_STATUS: rdata = 32'(irq_raw_r & irq_en_r);
        REG_REC_DROPS:      rdata = drops_r[RING_REC];
        REG_EXP_DROPS:      rdata = drops_r[RING_EXP];
        REG_EXP_MASK:       rdata = mask_word;
        REG_REC_DESCS:      rdata = descs_r[RING_REC];
        REG_EXP_DESCS:      rdata = descs_r[RING_EXP];
        default:            rdata = '0;
      endcase
    end
  end

  // read data from flops in the cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_data_r <= '0;
    end else if (rd) begin
      read_data_r <= mapped ? rdata : '0;
    end
  end

  // Decode error of the previous cycle's address, taken in every cycle and in
  // reset too, as in the core register file.
  always_ff @(posedge i_clk) begin
    addr_err_r <= ~mapped;
  end

  assign o_reg_rdata = read_data_r;
  assign o_reg_err = addr_err_r;

  // ==========================================================================
  // Control, halt and error capture
  // ==========================================================================

  assign ring_idle = ~run_r & ~i_busy;
  assign restart[RING_REC]         = wr_ok && (i_reg_addr == REG_DMA_CTRL) && i_reg_strb[1] &&
                                     i_reg_wdata[CTRL_REC_RESTART];
  assign restart[RING_EXP]         = wr_ok && (i_reg_addr == REG_DMA_CTRL) && i_reg_strb[1] &&
                                     i_reg_wdata[CTRL_EXP_RESTART];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= '0;
      halted_r   <= '0;
      err_src_r  <= '{default: ERR_NONE};
      err_resp_r <= '0;
      exp_mask_r <= '0;
      irq_en_r   <= '0;
    end else begin
      if (wr_ok && i_reg_addr == REG_DMA_CTRL && i_reg_strb[0]) begin
        run_r[RING_REC] <= i_reg_wdata[CTRL_REC_RUN];
        run_r[RING_EXP] <= i_reg_wdata[CTRL_EXP_RUN];
      end

      for (int c = 0; c < NUM_CH; c++) begin
        if (wr_ok && i_reg_addr == REG_EXP_MASK && lanes[c]) begin
          exp_mask_r[c] <= i_reg_wdata[c];
        end
      end

      if (wr_ok && i_reg_addr == REG_DMA_IRQ_EN && i_reg_strb[0]) begin
        irq_en_r <= i_reg_wdata[DMA_IRQ_W-1:0] & DMA_IRQ_MASK;
      end

      // first error kept, a halted ring restarts only once it is idle
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (i_err[r] && !halted_r[r]) begin
          halted_r[r]   <= 1'b1;
          err_src_r[r]  <= i_err_src[r];
          err_resp_r[r] <= i_err_resp[r];
        end else if (restart[r] && halted_r[r] && !i_busy[r]) begin
          halted_r[r]   <= 1'b0;
          err_src_r[r]  <= ERR_NONE;
          err_resp_r[r] <= '0;
        end
      end
    end
  end

  assign o_run      = run_r;
  assign o_halted   = halted_r;
  assign o_exp_mask = exp_mask_r;

  // ==========================================================================
  // Ring registers
  // ==========================================================================

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic                  sel;
    logic                  base_wr;
    logic                  size_wr;
    logic                  tail_wr;
    logic [          31:4] base_new;
    logic [RING_IDX_W-1:0] size_new;
    logic [          31:0] tail_new;
    logic [  RING_IDX_W:0] tail_dist;
    logic                  tail_keeps;
    logic [RING_IDX_W-1:0] head_next;
    logic [  RING_IDX_W:0] ahead_sum;
    logic [  RING_IDX_W:0] ahead_wrap;
    logic [RING_IDX_W-1:0] ahead_idx;

    assign sel = is_ring && wr_ok && (ring_sel == 1'(r));
    assign base_wr = sel && (ring_ofs == RING_BASE_OFS) && ring_idle[r];
    assign size_wr = sel && (ring_ofs == RING_SIZE_OFS) && ring_idle[r];
    assign tail_new = (32'(tail_r[r]) & ~lanes) | (i_reg_wdata & lanes);
    assign tail_wr = sel && (ring_ofs == RING_TAIL_OFS) && (tail_new < 32'(size_r[r])) &&
                     tail_keeps;
    assign base_new = (base_r[r] & ~lanes[31:4]) | (i_reg_wdata[31:4] & lanes[31:4]);
    assign size_new = (size_r[r] & ~lanes[RING_IDX_W-1:0]) |
                      (i_reg_wdata[RING_IDX_W-1:0] & lanes[RING_IDX_W-1:0]);
    assign ring_wr[r] = base_wr | size_wr;

    assign head_next = (head_r[r] == size_r[r] - 1'b1) ? '0 : head_r[r] + 1'b1;

    // A TAIL write may not take back a descriptor that a started job holds,
    // because HEAD would then advance past TAIL. Old HEAD and claim counts
    // are used, which is safe when a write-back lands in the same cycle.
    assign tail_dist = (tail_new[RING_IDX_W-1:0] >= head_r[r]) ?
                       (RING_IDX_W + 1)'(tail_new[RING_IDX_W-1:0]) - (RING_IDX_W + 1)'(head_r[r]) :
                       (RING_IDX_W + 1)'(tail_new[RING_IDX_W-1:0]) + (RING_IDX_W + 1)'(size_r[r]) -
                       (RING_IDX_W + 1)'(head_r[r]);
    assign tail_keeps = (tail_dist >= (RING_IDX_W + 1)'(i_claimed[r]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        base_r[r] <= '0;
        size_r[r] <= '0;
        head_r[r] <= '0;
        tail_r[r] <= '0;
      end else begin
        if (base_wr) begin
          base_r[r] <= base_new;
        end
        if (size_wr) begin
          size_r[r] <= size_new;
        end

        // a new ring starts empty
        if (ring_wr[r]) begin
          head_r[r] <= '0;
          tail_r[r] <= '0;
        end else begin
          if (i_head_adv[r]) begin
            head_r[r] <= head_next;
          end
          if (tail_wr) begin
            tail_r[r] <= tail_new[RING_IDX_W-1:0];
          end
        end
      end
    end

    // descriptors owned by the ring, HEAD up to TAIL
    assign o_owned[r] = (tail_r[r] >= head_r[r]) ? tail_r[r] - head_r[r]
                                                 : tail_r[r] + size_r[r] - head_r[r];

    // descriptor after the jobs in flight, read only while it is owned
    assign ahead_sum = {1'b0, head_r[r]} + (RING_IDX_W + 1)'(i_ahead[r]);
    assign ahead_wrap = ahead_sum - {1'b0, size_r[r]};
    assign ahead_idx      = (ahead_sum >= {1'b0, size_r[r]}) ? ahead_wrap[RING_IDX_W-1:0]
                                                             : ahead_sum[RING_IDX_W-1:0];
    assign o_desc_addr[r] = {base_r[r], 4'h0} + (AXI_ADDR_W'(ahead_idx) << DESC_SHIFT);

    logic unused_wrap;
    assign unused_wrap = ahead_wrap[RING_IDX_W];
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  function automatic logic [CNT32_W-1:0] sat_add(input logic [CNT32_W-1:0] value,
                                                 input logic [2:0] step);
    logic [CNT32_W:0] sum;
    sum = {1'b0, value} + (CNT32_W + 1)'(step);
    return sum[CNT32_W] ? '1 : sum[CNT32_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r <= '0;
      descs_r <= '0;
    end else begin
      drops_r[RING_REC] <= sat_add(drops_r[RING_REC], 3'(i_drops[RING_REC]));
      drops_r[RING_EXP] <= sat_add(drops_r[RING_EXP], 3'(i_drops[RING_EXP]) + 3'(i_exp_refused));
      for (int r = 0; r < NUM_RINGS; r++) begin
        descs_r[r] <= sat_add(descs_r[r], 3'(i_done[r]));
      end
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  always_comb begin
    irq_set                   = '0;
    irq_set[DMA_IRQ_REC_DONE] = i_done[RING_REC];
    irq_set[DMA_IRQ_REC_DROP] = |i_drops[RING_REC];
    irq_set[DMA_IRQ_REC_ERR]  = i_err[RING_REC] & ~halted_r[RING_REC];
    irq_set[DMA_IRQ_EXP_DONE] = i_done[RING_EXP];
    irq_set[DMA_IRQ_EXP_DROP] = |i_drops[RING_EXP] | i_exp_refused;
    irq_set[DMA_IRQ_EXP_ERR]  = i_err[RING_EXP] & ~halted_r[RING_EXP];
  end

  assign irq_clear = (wr_ok && i_reg_addr == REG_DMA_IRQ_RAW && i_reg_strb[0]) ?
                     i_reg_wdata[DMA_IRQ_W-1:0] : '0;

  // an event wins over a clear of the same bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r <= '0;
    end else begin
      irq_raw_r <= ((irq_raw_r & ~irq_clear) | irq_set) & DMA_IRQ_MASK;
    end
  end

  assign o_irq = |(irq_raw_r & irq_en_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_check
    // HEAD never passes TAIL, so every job in the queue holds an owned descriptor
    a_jobs_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_owned[r] >= RING_IDX_W'(i_ahead[r]));

    a_head_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_adv[r] |-> o_owned[r] != '0);

    a_indices_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      size_r[r] == '0 || (head_r[r] < size_r[r] && tail_r[r] < size_r[r]));

    a_no_ring_write_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_wr[r] |-> !i_busy[r] && !run_r[r]);
  end
`endif
// verilog_format: on

endmodule

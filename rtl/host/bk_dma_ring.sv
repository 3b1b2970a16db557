// ============================================================================
// bk_dma_ring.sv : descriptor ring engine, one job at a time
// ============================================================================

module bk_dma_ring
  import bk_dma_pkg::*;
#(
    parameter logic KIND = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // job source, the first beat carries the job's length and info
    input  logic                        i_src_valid,
    input  logic      [ AXI_DATA_W-1:0] i_src_data,
    output logic                        o_src_ready,
    input  logic      [JOB_BEATS_W-1:0] i_job_beats,
    input  job_info_t                   i_job_info,
    output logic                        o_job_done,

    // ring control
    input  logic                      i_run,
    input  logic                      i_halted,
    input  logic                      i_owned_any,
    input  logic     [AXI_ADDR_W-1:0] i_desc_addr,
    output logic                      o_busy,
    output logic                      o_head_adv,
    output logic                      o_done,
    output logic                      o_drop,
    output logic                      o_err,
    output err_src_e                  o_err_src,
    output logic     [           1:0] o_err_resp,

    // port arbiter
    output logic                   o_ar_valid,
    output logic [ AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                   i_ar_ready,
    input  logic                   i_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_r_data,
    input  logic [            1:0] i_r_resp,
    input  logic                   i_r_last,
    output logic                   o_aw_valid,
    output logic [ AXI_ADDR_W-1:0] o_aw_addr,
    output logic [BURST_LEN_W-1:0] o_aw_len,
    input  logic                   i_aw_ready,
    output logic                   o_w_valid,
    output logic [ AXI_DATA_W-1:0] o_w_data,
    input  logic                   i_w_ready,
    input  logic                   i_b_valid,
    input  logic [            1:0] i_b_resp
);

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_DESC_AR = 3'd1,
    ST_DESC_R  = 3'd2,
    ST_DATA    = 3'd3,
    ST_WB_AW   = 3'd4,
    ST_WB_B    = 3'd5,
    ST_DRAIN   = 3'd6
  } state_e;

  localparam int BUF_BEATS_W = AXI_ADDR_W - BEAT_SHIFT;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  state_e                         state_r;
  logic         [JOB_BEATS_W-1:0] job_beats_r;
  job_info_t                      job_info_r;
  logic         [ AXI_ADDR_W-1:0] desc_addr_r;
  logic                           r_second_r;
  logic                           r_err_r;
  logic         [            1:0] r_resp_r;
  logic         [BUF_BEATS_W-1:0] buf_addr_r;
  logic                           short_r;
  logic         [JOB_BEATS_W-1:0] aw_left_r;
  logic         [  OUT_CNT_W-1:0] out_cnt_r;
  logic                           job_err_r;
  logic                           wb_sent_r;
  logic                           delivered_r;
  logic         [JOB_BEATS_W-1:0] src_left_r;
  logic                           aw_wait_r;

  logic                           src_pop;
  logic                           start;
  logic                           take_job;
  logic                           aw_hs;
  logic                           w_hs;
  logic                           b_bad;
  logic                           desc_end;
  logic                           desc_bus_err;
  logic                           desc_used;
  logic                           data_end;
  logic         [       PAGE_W:0] page_left;
  logic         [JOB_BEATS_W-1:0] burst_beats;
  logic                           data_aw;
  desc_status_t                   status;

  // ==========================================================================
  // Job start
  // ==========================================================================

  assign start    = (state_r == ST_IDLE) && i_src_valid;
  assign take_job = i_run && !i_halted && i_owned_any;

  // ==========================================================================
  // Burst split
  // ==========================================================================

  // A burst ends at 16 beats, at the job's end or at the next 4 KB boundary.
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(buf_addr_r[PAGE_W-1:0]);

  always_comb begin
    burst_beats = JOB_BEATS_W'(BURST_MAX);
    if (aw_left_r < burst_beats) begin
      burst_beats = aw_left_r;
    end
    if (JOB_BEATS_W'(page_left) < burst_beats) begin
      burst_beats = JOB_BEATS_W'(page_left);
    end
  end

  // ==========================================================================
  // Port requests
  // ==========================================================================

  // A data address that has been presented stays up until it is taken, even
  // after an error response has stopped the job, so its burst is completed.
  assign data_aw    = (state_r == ST_DATA) && (aw_left_r != '0) &&
                      (aw_wait_r || (!job_err_r && (out_cnt_r != OUT_CNT_W'(OUTSTANDING))));

  assign o_ar_valid = (state_r == ST_DESC_AR);
  assign o_ar_addr = desc_addr_r;

  assign o_aw_valid = data_aw || (state_r == ST_WB_AW);
  assign o_aw_addr  = (state_r == ST_WB_AW) ? desc_addr_r + STATUS_OFS
                                            : {buf_addr_r, BEAT_SHIFT'(0)};
  assign o_aw_len = (state_r == ST_WB_AW) ? '0 : BURST_LEN_W'(burst_beats - 1'b1);

  always_comb begin
    status           = '0;
    status.done      = 1'b1;
    status.short_buf = short_r;
    status.kind      = KIND;
    status.ch        = job_info_r.ch;
    status.col       = job_info_r.col;
    status.seq       = job_info_r.seq;
    status.beats     = job_beats_r;
  end

  // write data from the source, or the status word
  always_comb begin
    if (state_r == ST_DATA) begin
      o_w_valid = i_src_valid;
      o_w_data  = i_src_data;
    end else begin
      o_w_valid = ((state_r == ST_WB_AW) || (state_r == ST_WB_B)) && !wb_sent_r;
      o_w_data  = status;
    end
  end

  assign o_src_ready = (state_r == ST_DATA) ? i_w_ready
                                            : (state_r == ST_DRAIN) && (src_left_r != '0);
  assign src_pop = o_src_ready && i_src_valid;

  assign aw_hs = o_aw_valid && i_aw_ready;
  assign w_hs = o_w_valid && i_w_ready;
  assign b_bad = i_b_valid && (i_b_resp != RESP_OKAY);
  assign desc_end = i_r_valid && i_r_last;
  assign desc_bus_err = r_err_r || (i_r_resp != RESP_OKAY);

  // A done flag in word 1 means the status of an earlier job is still there,
  // so its low half is no length. Nothing is written and the ring halts.
  assign desc_used = i_r_data[DONE_BIT];
  assign data_end = ((aw_left_r == '0) || job_err_r) && !data_aw && (out_cnt_r == '0);

  // ==========================================================================
  // Job state
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      r_second_r  <= 1'b0;
      r_err_r     <= 1'b0;
      r_resp_r    <= RESP_OKAY;
      short_r     <= 1'b0;
      aw_left_r   <= '0;
      out_cnt_r   <= '0;
      job_err_r   <= 1'b0;
      wb_sent_r   <= 1'b0;
      delivered_r <= 1'b0;
      src_left_r  <= '0;
      aw_wait_r   <= 1'b0;
    end else begin
      // beats still owed by the source
      if (start) begin
        src_left_r <= i_job_beats - JOB_BEATS_W'(src_pop);
      end else if (src_pop) begin
        src_left_r <= src_left_r - 1'b1;
      end

      aw_wait_r <= data_aw && !i_aw_ready;

      // outstanding data bursts
      if ((state_r == ST_DATA) && (aw_hs != i_b_valid)) begin
        out_cnt_r <= aw_hs ? out_cnt_r + 1'b1 : out_cnt_r - 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (start) begin
            short_r     <= 1'b0;
            job_err_r   <= 1'b0;
            wb_sent_r   <= 1'b0;
            delivered_r <= 1'b0;
            r_second_r  <= 1'b0;
            r_err_r     <= 1'b0;
            state_r     <= take_job ? ST_DESC_AR : ST_DRAIN;
          end
        end

        ST_DESC_AR: begin
          if (i_ar_ready) begin
            state_r <= ST_DESC_R;
          end
        end

        ST_DESC_R: begin
          if (i_r_valid) begin
            r_second_r <= 1'b1;
            if (i_r_resp != RESP_OKAY && !r_err_r) begin
              r_err_r  <= 1'b1;
              r_resp_r <= i_r_resp;
            end
          end
          if (desc_end) begin
            if (desc_bus_err || desc_used) begin
              state_r <= ST_DRAIN;
            end else if (BUF_BEATS_W'(job_beats_r) > i_r_data[AXI_ADDR_W-1:BEAT_SHIFT]) begin
              short_r <= 1'b1;
              state_r <= ST_WB_AW;
            end else begin
              aw_left_r <= job_beats_r;
              state_r   <= ST_DATA;
            end
          end
        end

        ST_DATA: begin
          if (aw_hs) begin
            aw_left_r <= aw_left_r - burst_beats;
          end
          if (b_bad) begin
            job_err_r <= 1'b1;
          end
          if (data_end) begin
            state_r <= job_err_r ? ST_DRAIN : ST_WB_AW;
          end
        end

        ST_WB_AW: begin
          if (w_hs) begin
            wb_sent_r <= 1'b1;
          end
          if (i_aw_ready) begin
            state_r <= ST_WB_B;
          end
        end

        ST_WB_B: begin
          if (w_hs) begin
            wb_sent_r <= 1'b1;
          end
          if (i_b_valid) begin
            delivered_r <= !b_bad && !short_r;
            state_r     <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (src_left_r == '0) begin
            state_r <= ST_IDLE;
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // job fields and addresses
  always_ff @(posedge i_clk) begin
    if (start) begin
      job_beats_r <= i_job_beats;
      job_info_r  <= i_job_info;
      desc_addr_r <= i_desc_addr;
    end

    // descriptor address word, the length word is checked as it arrives
    if ((state_r == ST_DESC_R) && i_r_valid && !r_second_r) begin
      buf_addr_r <= i_r_data[AXI_ADDR_W-1:BEAT_SHIFT];
    end

    if ((state_r == ST_DATA) && aw_hs) begin
      buf_addr_r <= buf_addr_r + BUF_BEATS_W'(burst_beats);
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  assign o_busy     = (state_r != ST_IDLE);
  assign o_head_adv = (state_r == ST_WB_B) && i_b_valid && !b_bad;
  assign o_done     = o_head_adv;
  assign o_job_done = (state_r == ST_DRAIN) && (src_left_r == '0);
  assign o_drop     = o_job_done && !delivered_r;

  always_comb begin
    o_err      = 1'b0;
    o_err_src  = ERR_NONE;
    o_err_resp = RESP_OKAY;
    if ((state_r == ST_DESC_R) && desc_end && desc_bus_err) begin
      o_err      = 1'b1;
      o_err_src  = ERR_DESC;
      o_err_resp = r_err_r ? r_resp_r : i_r_resp;
    end else if ((state_r == ST_DESC_R) && desc_end && desc_used) begin
      o_err      = 1'b1;
      o_err_src  = ERR_USED;
      o_err_resp = RESP_OKAY;
    end else if ((state_r == ST_DATA) && b_bad && !job_err_r) begin
      o_err      = 1'b1;
      o_err_src  = ERR_DATA;
      o_err_resp = i_b_resp;
    end else if ((state_r == ST_WB_B) && b_bad) begin
      o_err      = 1'b1;
      o_err_src  = ERR_WBACK;
      o_err_resp = i_b_resp;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // only the low address word and the done flag of a descriptor are used
  logic unused_rdata;
  assign unused_rdata = ^{i_r_data[DONE_BIT-1:AXI_ADDR_W], i_r_data[BEAT_SHIFT-1:0]};

  // verilog_format: off
`ifndef SYNTHESIS
  // responses arrive only for requests of this ring
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> state_r == ST_DESC_R);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> (state_r == ST_DATA && out_cnt_r != '0) || state_r == ST_WB_B);

  a_two_desc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_end |-> r_second_r);

  // bursts within 16 beats and one 4 KB page
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_aw |-> burst_beats != '0 && burst_beats <= JOB_BEATS_W'(BURST_MAX));

  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_aw |-> {1'b0, o_aw_addr[11:0]} + 13'({o_aw_len, 3'b111}) < 13'h1000);

  a_out_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cnt_r <= OUT_CNT_W'(OUTSTANDING));

  // requests held until taken
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(o_ar_addr));

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(o_aw_addr) && $stable(o_aw_len));

  // the source is never read past its job
  a_src_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    src_pop && !start |-> src_left_r != '0);

  a_job_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_job_beats != '0);

  // Copy of the descriptor as read, kept apart from the job registers. Data
  // go only into its buffer, and the status word only into a descriptor
  // read with OKAY and its done flag clear. Also proved in formal/dma.
  logic                   read_ok_r;
  logic [BUF_BEATS_W-1:0] read_buf_r;
  logic [BUF_BEATS_W-1:0] read_len_r;
  logic [  BUF_BEATS_W:0] burst_end;
  logic [  BUF_BEATS_W:0] buffer_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      read_ok_r <= 1'b0;
    end else if ((state_r == ST_DESC_R) && i_r_valid) begin
      if (!r_second_r) begin
        read_ok_r  <= (i_r_resp == RESP_OKAY);
        read_buf_r <= i_r_data[AXI_ADDR_W-1:BEAT_SHIFT];
      end else begin
        read_ok_r  <= read_ok_r && (i_r_resp == RESP_OKAY) && !desc_used;
        read_len_r <= i_r_data[AXI_ADDR_W-1:BEAT_SHIFT];
      end
    end
  end

  assign burst_end  = {1'b0, buf_addr_r} + (BUF_BEATS_W + 1)'(burst_beats);
  assign buffer_end = {1'b0, read_buf_r} + {1'b0, read_len_r};

  a_data_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_aw |-> read_ok_r && buf_addr_r >= read_buf_r && burst_end <= buffer_end);

  a_status_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_WB_AW |-> read_ok_r && o_aw_addr == desc_addr_r + STATUS_OFS);
`endif
// verilog_format: on

endmodule

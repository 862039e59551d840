// =============================================================================
// spb_output.sv : results in job order and info-bit packing
// =============================================================================

module spb_output
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Head of the job order
  input  logic                             head_valid,
  output logic                             head_ready,
  input  spb_job_t                         head_job,
  input  logic                             head_has_frame,
  input  logic            [   FRAME_W-1:0] head_frame,
  input  spb_status_e                      head_status,
  input  logic            [    ITER_W-1:0] head_iters,
  input  spb_cause_e                       head_cause,
  output logic                             head_free,
  input  spb_frame_info_t [NUM_FRAMES-1:0] frame_info,

  // Decision buffer read
  output logic                             db_req,
  output logic [   FRAME_W-1:0]            db_frame,
  output logic [   DBUF_AW-1:0]            db_addr,
  input  logic [DBUF_BANKS-1:0][SYM_W-1:0] db_rdata,

  // Result record
  output logic                        res_valid,
  input  logic                        res_ready,
  output spb_job_t                    res_job,
  output spb_status_e                 res_status,
  output logic        [   ITER_W-1:0] res_iters,
  output spb_cause_e                  res_cause,
  output logic        [LLR_CNT_W-1:0] res_info_bits,

  // Information bits
  output logic               bits_valid,
  input  logic               bits_ready,
  output logic [AXIS_DW-1:0] bits_data,
  output logic               bits_last
);

  localparam int ACC_W = 2 * AXIS_DW;
  localparam int FILL_W = $clog2(ACC_W);

  localparam logic [FIELD_M_W-1:0] M_GF256 = FIELD_M_W'(8);
  localparam logic [FILL_W-1:0] BEAT = FILL_W'(AXIS_DW);
  localparam logic [LLR_CNT_W-1:0] BEAT_BITS = LLR_CNT_W'(AXIS_DW);
  localparam logic [COL_W-1:0] GROUP_COLS = COL_W'(DBUF_BANKS);

  typedef enum logic [1:0] {
    OUT_IDLE   = 2'd0,
    OUT_RESULT = 2'd1,
    OUT_BITS   = 2'd2
  } out_state_e;

  out_state_e          state_q;
  logic [FRAME_W-1:0]  frame_q;
  logic                gf256_q;
  logic [COL_W-1:0]    k_q;
  logic [LLR_CNT_W-1:0] left_q;       // info bits still to send
  logic [DBUF_AW-1:0]  group_q;       // next group of eight columns
  logic                groups_done_q;
  logic                pending_q;     // read in flight
  logic [ACC_W-1:0]    acc_q;
  logic [FILL_W-1:0]   fill_q;
  logic                head_fire;
  logic                res_fire;
  logic                beat_fire;
  logic                with_bits;
  logic                read_fire;
  logic [LLR_CNT_W-1:0] head_bits;
  logic                group_last;
  logic [AXIS_DW-1:0]  group_bits;
  logic [FILL_W-1:0]   group_width;
  logic                with_bits_q;

  // ---------------------------------------------------------------------------
  // Result record
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [LLR_CNT_W-1:0] k;
    k         = LLR_CNT_W'(frame_info[head_frame].k);
    head_bits = (frame_info[head_frame].m == M_GF256) ? (k << 3) : ((k << 2) + (k << 1));
  end

  assign head_ready = (state_q == OUT_IDLE);
  assign head_fire  = head_valid && head_ready;
  assign res_fire   = res_valid && res_ready;
  assign with_bits  = head_has_frame && (head_status == ST_CONVERGED || head_status == ST_FAILED);

  always_ff @(posedge clk) begin
    if (head_fire) begin
      res_job       <= head_job;
      res_status    <= head_status;
      res_iters     <= head_iters;
      res_cause     <= head_cause;
      res_info_bits <= with_bits ? head_bits : '0;
      frame_q       <= head_frame;
      with_bits_q   <= with_bits;
      gf256_q       <= (frame_info[head_frame].m == M_GF256);
      k_q           <= frame_info[head_frame].k;
    end
  end

  assign res_valid = (state_q == OUT_RESULT);

  // ---------------------------------------------------------------------------
  // Decision reads, eight columns at a time
  // ---------------------------------------------------------------------------
  assign group_last = ({group_q, {DBUF_BANK_W{1'b0}}} + GROUP_COLS) >= k_q;
  assign read_fire  = (state_q == OUT_BITS) && !pending_q && !groups_done_q && (fill_q < BEAT);
  assign db_req     = read_fire;
  assign db_frame   = frame_q;
  assign db_addr    = group_q;

  always_comb begin
    group_bits = '0;
    for (int b = 0; b < DBUF_BANKS; b++) begin
      logic [SYM_W-1:0] sym;
      logic [COL_W-1:0] col;
      col = {group_q - 1'b1, DBUF_BANK_W'(unsigned'(b))};
      sym = (col < k_q) ? db_rdata[b] : '0;
      if (gf256_q) begin
        group_bits[b*SYM_W+:SYM_W] = sym;
      end else begin
        group_bits[b*(SYM_W-2)+:SYM_W-2] = sym[SYM_W-3:0];
      end
    end
    group_width = gf256_q ? FILL_W'(DBUF_BANKS * SYM_W) : FILL_W'(DBUF_BANKS * (SYM_W - 2));
  end

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  assign bits_valid = (state_q == OUT_BITS) && (fill_q >= BEAT || (groups_done_q && !pending_q && left_q != '0));
  assign bits_data  = acc_q[AXIS_DW-1:0];
  assign bits_last  = (left_q <= BEAT_BITS);
  assign beat_fire  = bits_valid && bits_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= OUT_IDLE;
      left_q        <= '0;
      group_q       <= '0;
      groups_done_q <= 1'b0;
      pending_q     <= 1'b0;
      fill_q        <= '0;
    end else begin
      case (state_q)
        OUT_IDLE: begin
          if (head_fire) begin
            state_q       <= OUT_RESULT;
            left_q        <= head_bits;
            group_q       <= '0;
            groups_done_q <= 1'b0;
            pending_q     <= 1'b0;
            fill_q        <= '0;
          end
        end
        OUT_RESULT: begin
          if (res_fire) begin
            state_q <= with_bits_q ? OUT_BITS : OUT_IDLE;
          end
        end
        OUT_BITS: begin
          pending_q <= read_fire;
          if (read_fire) begin
            group_q <= group_q + 1'b1;
            if (group_last) begin
              groups_done_q <= 1'b1;
            end
          end
          fill_q <= fill_q + (pending_q ? group_width : '0) - (beat_fire ? (bits_last ? fill_q : BEAT) : '0);
          if (beat_fire) begin
            left_q <= bits_last ? '0 : left_q - BEAT_BITS;
            if (bits_last) begin
              state_q <= OUT_IDLE;
            end
          end
        end
        default: begin
          state_q <= OUT_IDLE;
        end
      endcase
    end
  end

  // Packing: new bits go above the ones already held
  always_ff @(posedge clk) begin
    logic [ACC_W-1:0] next;
    next = acc_q;
    if (beat_fire) begin
      next = next >> AXIS_DW;
    end
    if (pending_q) begin
      next = next | (ACC_W'(group_bits) << (beat_fire ? fill_q - BEAT : fill_q));
    end
    if (head_fire) begin
      next = '0;
    end
    acc_q <= next;
  end


  assign head_free = (res_fire && !with_bits_q) || (beat_fire && bits_last);

endmodule

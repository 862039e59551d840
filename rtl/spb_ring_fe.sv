// =============================================================================
// spb_ring_fe.sv : Offload rings, descriptor fetch and job acceptance
// =============================================================================

// One descriptor is fetched at a time, from the enabled ring with the highest
// priority that has work and room for another job, round robin within a
// priority level. The fetched descriptor is accepted as a job, and its ring
// keeps an entry for it until the completion record has been written.
module spb_ring_fe
  import spb_pkg::*;
#(
  parameter int LEN_W = 16
) (
  input  logic clk,
  input  logic rst_n,
  input  logic enable,
  output logic idle,

  // Register bus
  input  spb_rbus_req_t rbus_req,
  output spb_rbus_rsp_t rbus_rsp,

  // Descriptor reads
  output logic               desc_cmd_valid,
  input  logic               desc_cmd_ready,
  output logic [ AXI_AW-1:0] desc_cmd_addr,
  output logic [  LEN_W-1:0] desc_cmd_len,
  input  logic               desc_valid,
  output logic               desc_ready,
  input  logic [AXIS_DW-1:0] desc_data,
  input  logic               desc_last,
  input  logic               desc_err,

  // Job acceptance
  output logic                           acc_valid,
  input  logic                           acc_ready,
  output logic              [SLOT_W-1:0] acc_slot,
  output spb_op_e                        acc_op,
  input  logic              [COPY_W-1:0] acc_copy,
  input  logic              [ GEN_W-1:0] acc_gen,
  input  spb_prof_hdr_t                  acc_hdr,
  input  spb_prof_derived_t              acc_derived,
  input  logic                           acc_ok,
  input  spb_cause_e                     acc_cause,

  // Accepted jobs
  input  logic              job_room,
  output logic              job_push,
  output spb_job_t          job,
  output spb_prof_hdr_t     job_hdr,
  output spb_prof_derived_t job_derived,
  output spb_desc_t         job_desc,

  // Completions in acceptance order
  input logic     cpl_valid,
  input spb_cpl_t cpl,

  // Completion record writes
  output logic               rec_cmd_valid,
  input  logic               rec_cmd_ready,
  output logic [ AXI_AW-1:0] rec_cmd_addr,
  output logic [  LEN_W-1:0] rec_cmd_len,
  output logic               rec_valid,
  input  logic               rec_ready,
  output logic [AXIS_DW-1:0] rec_data,
  input  logic               rec_done,
  input  logic               rec_err,

  // Software abort by ring and tag
  input  logic              abort_valid,
  input  logic [RING_W-1:0] abort_ring,
  input  logic [ TAG_W-1:0] abort_tag,
  output logic              abort_hit,
  output logic [ SEQ_W-1:0] abort_seq,

  // Events
  output logic       evt_completion,
  output logic       evt_desc_error,
  output logic       evt_cpl_error,
  output logic       error_info_valid,
  output logic [4:0] error_info,
  output logic       accepted_inc,
  output logic       completed_inc
);

  localparam int IW = RING_LOG2_MAX;
  localparam int SQ_LINE = AXI_AW - 5;
  localparam int CQ_LINE = AXI_AW - 4;
  localparam int DESC_BEATS = DESC_BYTES / (AXIS_DW / 8);

  typedef logic [IW-1:0] idx_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [3:0] size_t4;
  typedef logic [$clog2(CQ_DEPTH):0] held_t;

  localparam held_t HELD_FULL = held_t'(CQ_DEPTH);

  function automatic idx_t size_mask(size_t4 size);
    if (size > size_t4'(RING_LOG2_MAX)) begin
      return '1;
    end
    return idx_t'((13'd1 << size) - 13'd1);
  endfunction

  // ---------------------------------------------------------------------------
  // Ring registers
  // ---------------------------------------------------------------------------
  logic   [NUM_RINGS-1:0][SQ_LINE-1:0] sq_line_q;
  size_t4 [NUM_RINGS-1:0]              sq_size_q;
  idx_t   [NUM_RINGS-1:0]              sq_tail_q;
  idx_t   [NUM_RINGS-1:0]              sq_head_q;
  logic   [NUM_RINGS-1:0][CQ_LINE-1:0] cq_line_q;
  size_t4 [NUM_RINGS-1:0]              cq_size_q;
  idx_t   [NUM_RINGS-1:0]              cq_head_q;
  logic   [NUM_RINGS-1:0]              ring_en_q;
  logic   [NUM_RINGS-1:0][1:0]         prio_q;
  logic   [NUM_RINGS-1:0]              desc_err_q;
  logic   [NUM_RINGS-1:0]              cpl_err_q;
  idx_t   [NUM_RINGS-1:0]              cq_tail;
  idx_t   [NUM_RINGS-1:0]              cq_mask;
  idx_t   [NUM_RINGS-1:0]              sq_mask;
  held_t  [NUM_RINGS-1:0]              held;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      sq_mask[r] = size_mask(sq_size_q[r]);
      cq_mask[r] = size_mask(cq_size_q[r]);
    end
  end

  ring_t      reg_ring;
  logic [5:0] reg_offset;
  logic       reg_mapped;
  logic       reg_locked;
  logic       reg_err;
  logic       reg_write;
  logic [31:0] reg_rdata;

  assign reg_ring   = rbus_req.addr[7:6];
  assign reg_offset = rbus_req.addr[5:0];
  assign reg_mapped = reg_offset <= RING_STATUS;

  always_comb begin
    case (reg_offset)
      RING_SQ_BASE_LO,
      RING_SQ_BASE_HI,
      RING_SQ_SIZE,
      RING_SQ_HEAD,
      RING_CQ_BASE_LO,
      RING_CQ_BASE_HI,
      RING_CQ_SIZE,
      RING_CQ_TAIL: reg_locked = ring_en_q[reg_ring];
      default:      reg_locked = 1'b0;
    endcase
  end

  assign reg_err   = !reg_mapped || (rbus_req.write && reg_locked);
  assign reg_write = rbus_req.valid && rbus_req.write && !reg_err;

  always_comb begin
    reg_rdata = '0;
    case (reg_offset)
      RING_SQ_BASE_LO: reg_rdata = {sq_line_q[reg_ring][26:0], 5'b0};
      RING_SQ_BASE_HI: reg_rdata = {24'b0, sq_line_q[reg_ring][SQ_LINE-1:27]};
      RING_SQ_SIZE:    reg_rdata = {28'b0, sq_size_q[reg_ring]};
      RING_SQ_TAIL:    reg_rdata = {20'b0, sq_tail_q[reg_ring]};
      RING_SQ_HEAD:    reg_rdata = {20'b0, sq_head_q[reg_ring]};
      RING_CQ_BASE_LO: reg_rdata = {cq_line_q[reg_ring][27:0], 4'b0};
      RING_CQ_BASE_HI: reg_rdata = {24'b0, cq_line_q[reg_ring][CQ_LINE-1:28]};
      RING_CQ_SIZE:    reg_rdata = {28'b0, cq_size_q[reg_ring]};
      RING_CQ_HEAD:    reg_rdata = {20'b0, cq_head_q[reg_ring]};
      RING_CQ_TAIL:    reg_rdata = {20'b0, cq_tail[reg_ring]};
      RING_CTRL:       reg_rdata = {29'b0, prio_q[reg_ring], ring_en_q[reg_ring]};
      RING_STATUS:     reg_rdata = {16'b0, 3'b0, held[reg_ring], 5'b0, desc_err_q[reg_ring] || cpl_err_q[reg_ring],
                                    cpl_err_q[reg_ring], desc_err_q[reg_ring]};
      default:         reg_rdata = '0;
    endcase
  end

  always_comb begin
    rbus_rsp.ready = rbus_req.valid;
    rbus_rsp.err   = reg_err;
    rbus_rsp.rdata = (rbus_req.write || reg_err) ? '0 : reg_rdata;
  end

  // Error bits: an event in the cycle of its clear keeps the bit set
  logic [NUM_RINGS-1:0] desc_err_set;
  logic [NUM_RINGS-1:0] cpl_err_set;
  logic                 rec_written;
  logic                 rec_failed;
  ring_t                rec_ring;
  logic [NUM_RINGS-1:0] cq_moved;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      cq_moved[r] = reg_write && reg_ring == ring_t'(unsigned'(r))
                 && (reg_offset == RING_CQ_BASE_LO || reg_offset == RING_CQ_BASE_HI || reg_offset == RING_CQ_SIZE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_line_q  <= '0;
      sq_size_q  <= '0;
      sq_tail_q  <= '0;
      cq_line_q  <= '0;
      cq_size_q  <= '0;
      cq_head_q  <= '0;
      ring_en_q  <= '0;
      prio_q     <= '0;
      desc_err_q <= '0;
      cpl_err_q  <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (reg_write && reg_ring == ring_t'(unsigned'(r))) begin
          case (reg_offset)
            RING_SQ_BASE_LO: sq_line_q[r][26:0]         <= rbus_req.wdata[31:5];
            RING_SQ_BASE_HI: sq_line_q[r][SQ_LINE-1:27] <= rbus_req.wdata[7:0];
            RING_SQ_SIZE:    sq_size_q[r]               <= rbus_req.wdata[3:0];
            RING_SQ_TAIL:    sq_tail_q[r]               <= rbus_req.wdata[IW-1:0];
            RING_CQ_BASE_LO: cq_line_q[r][27:0]         <= rbus_req.wdata[31:4];
            RING_CQ_BASE_HI: cq_line_q[r][CQ_LINE-1:28] <= rbus_req.wdata[7:0];
            RING_CQ_SIZE:    cq_size_q[r]               <= rbus_req.wdata[3:0];
            RING_CQ_HEAD:    cq_head_q[r]               <= rbus_req.wdata[IW-1:0];
            RING_CTRL: begin
              ring_en_q[r] <= rbus_req.wdata[0];
              prio_q[r]    <= rbus_req.wdata[2:1];
            end
            default: begin
            end
          endcase
        end
        if (desc_err_set[r]) begin
          desc_err_q[r] <= 1'b1;
        end else if (reg_write && reg_ring == ring_t'(unsigned'(r)) && reg_offset == RING_STATUS
                     && rbus_req.wdata[0]) begin
          desc_err_q[r] <= 1'b0;
        end
        if (cpl_err_set[r]) begin
          cpl_err_q[r] <= 1'b1;
        end else if (reg_write && reg_ring == ring_t'(unsigned'(r)) && reg_offset == RING_STATUS
                     && rbus_req.wdata[1]) begin
          cpl_err_q[r] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    F_IDLE,
    F_ADDR,
    F_CMD,
    F_DATA,
    F_HOLD
  } fetch_state_e;

  fetch_state_e         fetch_state_q;
  logic [NUM_RINGS-1:0] eligible;
  logic [1:0]           top_prio;
  ring_t [3:0]          rr_q;
  ring_t                pick;
  logic                 pick_any;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      eligible[r] = enable && ring_en_q[r] && !desc_err_q[r] && !cpl_err_q[r]
                 && (sq_head_q[r] & sq_mask[r]) != (sq_tail_q[r] & sq_mask[r])
                 && held[r] < HELD_FULL;
    end
  end

  always_comb begin
    ring_t r;
    top_prio = '0;
    for (int k = 0; k < NUM_RINGS; k++) begin
      if (eligible[k] && prio_q[k] > top_prio) begin
        top_prio = prio_q[k];
      end
    end
    pick_any = 1'b0;
    pick     = '0;
    for (int k = NUM_RINGS - 1; k >= 0; k--) begin
      r = rr_q[top_prio] + ring_t'(unsigned'(k));
      if (eligible[r] && prio_q[r] == top_prio) begin
        pick_any = 1'b1;
        pick     = r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------
  ring_t                             fetch_ring_q;
  logic [DESC_BEATS-1:0][AXIS_DW-1:0] desc_q;
  logic [$clog2(DESC_BEATS)-1:0]     desc_beat_q;
  logic                              desc_bad_q;
  logic                              desc_fire;
  logic                              acc_fire;
  logic [SEQ_W-1:0]                  seq_q;
  spb_desc_t                         desc;

  assign desc_fire      = desc_valid && desc_ready;
  assign desc_ready     = fetch_state_q == F_DATA;
  assign desc_cmd_valid = fetch_state_q == F_CMD;
  assign desc_cmd_len   = LEN_W'(DESC_BYTES);
  assign desc           = spb_desc_t'(desc_q);

  assign acc_valid = fetch_state_q == F_HOLD && enable && job_room;
  assign acc_slot  = desc.slot;
  assign acc_op    = desc.op;
  assign acc_fire  = acc_valid && acc_ready;

  always_comb begin
    desc_err_set = '0;
    desc_err_set[fetch_ring_q] = desc_fire && desc_last && (desc_bad_q || desc_err);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state_q <= F_IDLE;
      rr_q          <= '0;
      sq_head_q     <= '0;
      seq_q         <= '0;
      desc_beat_q   <= '0;
      desc_bad_q    <= 1'b0;
    end else begin
      case (fetch_state_q)
        F_IDLE: begin
          if (pick_any) begin
            fetch_state_q  <= F_ADDR;
            rr_q[top_prio] <= pick + ring_t'(1);
          end
        end
        F_ADDR: begin
          fetch_state_q <= F_CMD;
        end
        F_CMD: begin
          if (desc_cmd_ready) begin
            fetch_state_q <= F_DATA;
            desc_beat_q   <= '0;
            desc_bad_q    <= 1'b0;
          end
        end
        F_DATA: begin
          if (desc_fire) begin
            desc_beat_q <= desc_beat_q + 1'b1;
            desc_bad_q  <= desc_bad_q || desc_err;
            if (desc_last) begin
              fetch_state_q <= (desc_bad_q || desc_err) ? F_IDLE : F_HOLD;
            end
          end
        end
        F_HOLD: begin
          if (acc_fire) begin
            fetch_state_q           <= F_IDLE;
            sq_head_q[fetch_ring_q] <= (sq_head_q[fetch_ring_q] + idx_t'(1)) & sq_mask[fetch_ring_q];
            seq_q                   <= seq_q + SEQ_W'(1'b1);
          end
        end
        default: begin
          fetch_state_q <= F_IDLE;
        end
      endcase
    end
  end

  // A descriptor held while CTRL.ENABLE is clear is off AXI and starts no
  // job, so it counts as idle. The fetcher can leave F_IDLE in the cycle in
  // which CTRL.ENABLE is cleared, so a pick counts as busy in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= (fetch_state_q == F_IDLE && !pick_any) || (fetch_state_q == F_HOLD && !enable);
    end
  end

  // The address add takes a cycle of its own after the pick, off the path
  // from the enable input through the arbiter.
  always_ff @(posedge clk) begin
    if (fetch_state_q == F_IDLE && pick_any) begin
      fetch_ring_q <= pick;
    end
    if (fetch_state_q == F_ADDR) begin
      desc_cmd_addr <= {sq_line_q[fetch_ring_q] + SQ_LINE'(sq_head_q[fetch_ring_q] & sq_mask[fetch_ring_q]), 5'b00000};
    end
    if (desc_fire) begin
      desc_q[desc_beat_q] <= desc_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Accepted job
  // ---------------------------------------------------------------------------
  always_comb begin
    job_push        = acc_fire;
    job.seq         = seq_q;
    job.op          = desc.op;
    job.ring        = fetch_ring_q;
    job.tag         = desc.tag;
    job.slot        = desc.slot;
    job.copy        = acc_copy;
    job.gen         = acc_gen;
    job.copy_ok     = acc_ok;
    job.copy_cause  = acc_cause;
    job.rv          = desc.rv;
    job.harq        = desc.harq;
    job.new_data    = desc.new_data;
    job_hdr         = acc_hdr;
    job_derived     = acc_derived;
    job_desc        = desc;
  end

  // ---------------------------------------------------------------------------
  // Completion queues
  // ---------------------------------------------------------------------------
  spb_ring_cq u_cq (
    .clk          (clk),
    .rst_n        (rst_n),
    .cq_line      (cq_line_q),
    .cq_mask      (cq_mask),
    .cq_head      (cq_head_q),
    .cq_stopped   (cpl_err_q | ~ring_en_q),
    .cq_moved     (cq_moved),
    .cq_tail      (cq_tail),
    .held         (held),
    .acc_push     (acc_fire),
    .acc_ring     (fetch_ring_q),
    .acc_tag      (desc.tag),
    .acc_seq      (seq_q),
    .cpl_valid    (cpl_valid),
    .cpl          (cpl),
    .rec_cmd_valid(rec_cmd_valid),
    .rec_cmd_ready(rec_cmd_ready),
    .rec_cmd_addr (rec_cmd_addr),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_data     (rec_data),
    .rec_done     (rec_done),
    .rec_err      (rec_err),
    .rec_written  (rec_written),
    .rec_failed   (rec_failed),
    .rec_ring     (rec_ring),
    .abort_valid  (abort_valid),
    .abort_ring   (abort_ring),
    .abort_tag    (abort_tag),
    .abort_hit    (abort_hit),
    .abort_seq    (abort_seq)
  );

  assign rec_cmd_len = LEN_W'(CPL_BYTES);

  always_comb begin
    cpl_err_set = '0;
    cpl_err_set[rec_ring] = rec_failed;
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  assign evt_completion   = rec_written;
  assign evt_desc_error   = desc_err_set != '0;
  assign evt_cpl_error    = rec_failed;
  assign error_info_valid = rec_failed || evt_desc_error;
  assign error_info       = rec_failed ? {1'b1, 1'b0, 1'b1, rec_ring} : {1'b0, 1'b1, 1'b0, fetch_ring_q};
  assign accepted_inc     = acc_fire;
  assign completed_inc    = rec_written;

endmodule

// =============================================================================
// spb_frame_table.sv : job order, frame states and decoding slots
// =============================================================================

module spb_frame_table
  import spb_pkg::*;
  import spb_core_pkg::*;
#(
  parameter int ORDER_DEPTH = 8
) (
  input logic clk,
  input logic rst_n,

  // Jobs in acceptance order
  input  logic              job_valid,
  output logic              job_ready,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_der,

  // Software abort
  input logic             abort_valid,
  input logic [SEQ_W-1:0] abort_seq,

  // Former start
  output logic                          stage_valid,
  input  logic                          stage_ready,
  output logic            [FRAME_W-1:0] stage_frame,
  output spb_frame_info_t               stage_info,

  // LLR stream of the frame in staging
  input logic       llr_fire,
  input logic       llr_end,
  input logic       llr_abort,
  input spb_cause_e llr_cause,

  // Former done
  input  logic               done_valid,
  output logic               done_ready,
  input  logic [FRAME_W-1:0] done_frame,
  input  logic               done_abort,
  input  logic               done_bad_poly,
  input  logic               stage_writes_idle,

  // Decoding slots
  output logic        [NUM_DEC_SLOTS-1:0]              slot_start,
  output logic        [NUM_DEC_SLOTS-1:0]              slot_busy,
  output logic        [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  output logic        [NUM_DEC_SLOTS-1:0]              slot_abort,
  output logic        [NUM_DEC_SLOTS-1:0]              slot_mapped,
  input  logic        [NUM_DEC_SLOTS-1:0]              slot_open,
  output logic        [NUM_DEC_SLOTS-1:0]              slot_old_busy,
  output logic        [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame,
  input  logic        [NUM_DEC_SLOTS-1:0]              slot_done,
  input  logic        [NUM_DEC_SLOTS-1:0]              slot_done_old,
  input  spb_status_e [NUM_DEC_SLOTS-1:0]              slot_status,
  input  logic        [NUM_DEC_SLOTS-1:0][ ITER_W-1:0] slot_iters,

  // Frame records
  output spb_frame_info_t [NUM_FRAMES-1:0] frame_info,

  // Page table writes
  output logic                  map_valid,
  output logic [   FRAME_W-1:0] map_frame,
  output logic [MSG_PAGE_W-1:0] map_index,
  output logic [MSG_PAGE_W-1:0] map_page,

  // Copy release
  output logic              rel_valid,
  output logic [COPY_W-1:0] rel_copy,

  // Output stage, head of the job order
  output logic                      out_valid,
  input  logic                      out_ready,
  output spb_job_t                  out_job,
  output logic                      out_has_frame,
  output logic        [FRAME_W-1:0] out_frame,
  output spb_status_e               out_status,
  output logic        [ ITER_W-1:0] out_iters,
  output spb_cause_e                out_cause,
  input  logic                      out_free
);

  localparam int ORD_W = $clog2(ORDER_DEPTH);
  localparam int ORD_CW = $clog2(ORDER_DEPTH + 1);

  localparam logic [ORD_CW-1:0] ORD_FULL = ORD_CW'(ORDER_DEPTH);
  localparam logic [ORD_W-1:0] ORD_LAST = ORD_W'(ORDER_DEPTH - 1);
  localparam logic [NM_W-1:0] NM_NARROW = NM_W'(ENTRIES_PER_WORD);
  localparam logic [FIELD_M_W-1:0] M_GF256 = FIELD_M_W'(8);
  localparam logic [MSG_AW:0] PAGE_ROUND = (MSG_AW + 1)'(MSG_PAGE_WORDS - 1);
  localparam int PAGE_SHIFT = $clog2(MSG_PAGE_WORDS);

  // ---------------------------------------------------------------------------
  // Frame entries
  // ---------------------------------------------------------------------------
  frame_state_e    [NUM_FRAMES-1:0]                 state_q;
  spb_frame_info_t [NUM_FRAMES-1:0]                 info_q;
  logic            [NUM_FRAMES-1:0][PAGE_CNT_W-1:0] pages_q;
  logic            [NUM_FRAMES-1:0][PAGE_CNT_W-1:0] chan_pages_q;
  logic            [NUM_FRAMES-1:0]                 mapped_q;
  spb_status_e     [NUM_FRAMES-1:0]                 status_q;
  logic            [NUM_FRAMES-1:0][ITER_W-1:0]     iters_q;
  spb_cause_e      [NUM_FRAMES-1:0]                 cause_q;
  spb_cause_e      [NUM_FRAMES-1:0]                 llr_cause_q;
  logic            [NUM_FRAMES-1:0]                 aborted_q;
  logic            [NUM_FRAMES-1:0]                 rel_pend_q;
  logic            [NUM_FRAMES-1:0]                 page_pend;
  logic            [NUM_FRAMES-1:0]                 page_end;

  // ---------------------------------------------------------------------------
  // Job order
  // ---------------------------------------------------------------------------
  spb_job_t [ORDER_DEPTH-1:0]              ord_job_q;
  logic     [ORDER_DEPTH-1:0]              ord_frame_job_q;
  logic     [ORDER_DEPTH-1:0][FRAME_W-1:0] ord_frame_q;
  logic     [ORDER_DEPTH-1:0]              ord_aborted_q;
  logic     [ORD_W-1:0]                    ord_head_q;
  logic     [ORD_W-1:0]                    ord_tail_q;
  logic     [ORD_CW-1:0]                   ord_count_q;
  logic                                    head_started_q;

  logic                 free_any;
  logic [FRAME_W-1:0]   free_frame;
  logic                 job_fire;
  logic                 job_frame;
  logic                 job_aborted;
  logic                 out_fire;
  logic [FRAME_W-1:0]   head_frame;
  logic                 head_frame_job;
  logic [ORDER_DEPTH-1:0] ord_live;
  logic [ORDER_DEPTH-1:0] ord_abort_hit;
  logic [NUM_FRAMES-1:0]  rel_pick;
  logic                   frame_rel;
  logic                   job_rel_q;
  logic [COPY_W-1:0]      job_rel_copy_q;
  logic                   stage_head_valid;
  logic [FRAME_W-1:0]     stage_head;
  logic                   stage_fire;
  logic                   alloc_ready;
  logic                   c2v_busy;
  logic [FRAME_W-1:0]     c2v_frame;
  logic                   c2v_drop;
  logic                   c2v_returning;
  logic                   c2v_orphan;
  logic [PAGE_CNT_W-1:0]  stage_pages;
  logic [PAGE_CNT_W-1:0]  stage_chan_pages;
  logic [MSG_PAGE_W-1:0]  stage_c2v_pages;
  logic                   c2v_done_valid;
  logic [FRAME_W-1:0]     c2v_done_frame;
  logic                   page_free_valid;
  logic [FRAME_W-1:0]     page_free_frame;
  logic                   stage_queue_ready;
  logic                   input_queue_ready;
  logic                   input_valid;
  logic [FRAME_W-1:0]     input_frame;
  logic                   ready_queue_ready;

  always_comb begin
    free_any   = 1'b0;
    free_frame = '0;
    for (int f = NUM_FRAMES - 1; f >= 0; f--) begin
      if (state_q[f] == FRAME_FREE) begin
        free_any   = 1'b1;
        free_frame = FRAME_W'(unsigned'(f));
      end
    end
  end

  assign job_frame   = job.copy_ok;
  assign job_ready   = (ord_count_q != ORD_FULL) && (!job_frame || (free_any && stage_queue_ready));
  assign job_fire    = job_valid && job_ready;
  assign job_aborted = abort_valid && (abort_seq == job.seq);

  assign head_frame     = ord_frame_q[ord_head_q];
  assign head_frame_job = ord_frame_job_q[ord_head_q];
  assign out_fire       = out_valid && out_ready;

  // An abort matches every queued job whose final status is not yet fixed
  always_comb begin
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      logic [ORD_W-1:0] age;
      age              = ORD_W'(unsigned'(i)) - ord_head_q;
      ord_live[i]      = (ORD_CW'(age) < ord_count_q);
      ord_abort_hit[i] = abort_valid && ord_live[i] && (ord_job_q[i].seq == abort_seq)
                      && !(age == '0 && (head_started_q || out_fire));
    end
  end

  function automatic logic [ORD_W-1:0] ord_next(input logic [ORD_W-1:0] ptr);
    if (ptr == ORD_LAST) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_head_q      <= '0;
      ord_tail_q      <= '0;
      ord_count_q     <= '0;
      ord_aborted_q   <= '0;
      head_started_q  <= 1'b0;
    end else begin
      if (job_fire) begin
        ord_tail_q                <= ord_next(ord_tail_q);
        ord_aborted_q[ord_tail_q] <= job_aborted;
      end
      if (out_free) begin
        ord_head_q     <= ord_next(ord_head_q);
        head_started_q <= 1'b0;
      end else if (out_fire) begin
        head_started_q <= 1'b1;
      end
      ord_count_q <= ord_count_q + ORD_CW'(job_fire) - ORD_CW'(out_free);

      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (ord_abort_hit[i]) begin
          ord_aborted_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      ord_job_q[ord_tail_q]       <= job;
      ord_frame_job_q[ord_tail_q] <= job_frame;
      ord_frame_q[ord_tail_q]     <= free_frame;
    end
  end

  // ---------------------------------------------------------------------------
  // Page allocation and staging in job order
  // ---------------------------------------------------------------------------

  spb_core_fifo #(
    .T    (logic [FRAME_W-1:0]),
    .DEPTH(NUM_FRAMES)
  ) u_stage_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(job_fire && job_frame),
    .push_ready(stage_queue_ready),
    .push_data (free_frame),
    .pop_valid (stage_head_valid),
    .pop_ready (stage_fire),
    .pop_data  (stage_head)
  );

  // The C2V group takes the pages ahead of the channel group
  assign stage_pages      = pages_q[stage_head];
  assign stage_chan_pages = chan_pages_q[stage_head];
  assign stage_c2v_pages  = MSG_PAGE_W'(stage_pages - stage_chan_pages);

  spb_page_alloc u_pages (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (stage_head_valid),
    .req_frame     (stage_head),
    .req_first     (stage_c2v_pages),
    .req_pages     (stage_pages),
    .grant_valid   (alloc_ready),
    .grant_take    (stage_fire),
    .c2v_busy      (c2v_busy),
    .c2v_frame     (c2v_frame),
    .c2v_drop      (c2v_drop),
    .c2v_done_valid(c2v_done_valid),
    .c2v_done_frame(c2v_done_frame),
    .free_valid    (page_free_valid),
    .free_frame    (page_free_frame),
    .map_valid     (map_valid),
    .map_frame     (map_frame),
    .map_index     (map_index),
    .map_page      (map_page)
  );

  // The C2V group of a frame that returns its pages, or of an aborted frame
  // that has not taken a slot, is withdrawn. An aborted frame in a slot keeps
  // its group, because its staged layer must still issue before the slot seals.
  assign c2v_returning = page_pend[c2v_frame];
  assign c2v_orphan    = aborted_q[c2v_frame] && (state_q[c2v_frame] != FRAME_DECODE);
  assign c2v_drop      = c2v_busy && (c2v_returning || c2v_orphan);

  assign stage_valid = stage_head_valid && alloc_ready && input_queue_ready;
  assign stage_fire  = stage_valid && stage_ready;
  assign stage_frame = stage_head;
  assign stage_info  = info_q[stage_head];

  // Frames whose LLR stream is still to come, so that an abort beat finds its frame
  spb_core_fifo #(
    .T    (logic [FRAME_W-1:0]),
    .DEPTH(NUM_FRAMES)
  ) u_input_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(stage_fire),
    .push_ready(input_queue_ready),
    .push_data (stage_head),
    .pop_valid (input_valid),
    .pop_ready (llr_fire && llr_end),
    .pop_data  (input_frame)
  );

  // ---------------------------------------------------------------------------
  // Staged frames waiting for a slot
  // ---------------------------------------------------------------------------
  logic               done_fire;
  logic               ready_valid;
  logic [FRAME_W-1:0] ready_frame;
  logic               assign_fire;
  logic [SLOT_IDX_W-1:0] assign_slot;
  logic               assign_any;

  assign done_ready = stage_writes_idle && ready_queue_ready;
  assign done_fire  = done_valid && done_ready;

  spb_core_fifo #(
    .T    (logic [FRAME_W-1:0]),
    .DEPTH(NUM_FRAMES)
  ) u_ready_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(done_fire && !done_abort && !done_bad_poly),
    .push_ready(ready_queue_ready),
    .push_data (done_frame),
    .pop_valid (ready_valid),
    .pop_ready (assign_fire),
    .pop_data  (ready_frame)
  );

  logic [NUM_DEC_SLOTS-1:0]              slot_busy_q;
  logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame_q;
  logic [NUM_DEC_SLOTS-1:0]              slot_start_q;
  logic [NUM_DEC_SLOTS-1:0]              slot_old_busy_q;
  logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame_q;
  logic                                  assign_renew;

  // A free slot first, then a slot whose frame is sealed and still retiring
  always_comb begin
    assign_any   = 1'b0;
    assign_renew = 1'b0;
    assign_slot  = '0;
    for (int s = NUM_DEC_SLOTS - 1; s >= 0; s--) begin
      if (slot_busy_q[s] && slot_open[s] && !slot_done[s] && !slot_old_busy_q[s]) begin
        assign_any   = 1'b1;
        assign_renew = 1'b1;
        assign_slot  = SLOT_IDX_W'(unsigned'(s));
      end
    end
    for (int s = NUM_DEC_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        assign_any   = 1'b1;
        assign_renew = 1'b0;
        assign_slot  = SLOT_IDX_W'(unsigned'(s));
      end
    end
  end

  // An aborted frame leaves the ready queue without taking a slot
  assign assign_fire = ready_valid && (assign_any || aborted_q[ready_frame]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q     <= '0;
      slot_start_q    <= '0;
      slot_old_busy_q <= '0;
    end else begin
      slot_start_q <= '0;
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (slot_done[s]) begin
          slot_busy_q[s] <= 1'b0;
        end
        if (slot_done_old[s]) begin
          slot_old_busy_q[s] <= 1'b0;
        end
      end
      if (assign_fire && !aborted_q[ready_frame]) begin
        slot_busy_q[assign_slot]     <= 1'b1;
        slot_start_q[assign_slot]    <= 1'b1;
        slot_old_busy_q[assign_slot] <= assign_renew;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (assign_fire && !aborted_q[ready_frame]) begin
      slot_frame_q[assign_slot]     <= ready_frame;
      slot_old_frame_q[assign_slot] <= slot_frame_q[assign_slot];
    end
  end

  assign slot_start     = slot_start_q;
  assign slot_busy      = slot_busy_q;
  assign slot_frame     = slot_frame_q;
  assign slot_old_busy  = slot_old_busy_q;
  assign slot_old_frame = slot_old_frame_q;

  // A frame can take a slot before its C2V group is mapped, and its first
  // layer is held at issue until then
  always_comb begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      slot_abort[s]  = slot_busy_q[s] && aborted_q[slot_frame_q[s]];
      slot_mapped[s] = slot_busy_q[s] && mapped_q[slot_frame_q[s]];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state updates
  // ---------------------------------------------------------------------------
  logic [MSG_AW:0]   job_words;
  logic [MSG_AW:0]   chan_words;
  logic [MSG_AW-1:0] base_frame_words;
  logic [MSG_AW-1:0] base_chan_words;

  assign job_words  = ((MSG_AW + 1)'(job_hdr.n) + (MSG_AW + 1)'(job_hdr.edges)) << (job_hdr.nm > NM_NARROW);
  assign chan_words = (MSG_AW + 1)'(job_hdr.n) << (job_hdr.nm > NM_NARROW);

  // Channel messages at the end of the frame's pages
  // The base is written in the cycle after acceptance, off the job path. It is
  // first read when the frame stages, which is at least two cycles later.
  logic               base_valid_q;
  logic [FRAME_W-1:0] base_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid_q <= 1'b0;
    end else begin
      base_valid_q <= job_fire && job_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire && job_frame) begin
      base_frame_q <= free_frame;
    end
  end

  assign base_frame_words = MSG_AW'((MSG_AW + 1)'(pages_q[base_frame_q]) << PAGE_SHIFT);
  assign base_chan_words  = MSG_AW'(info_q[base_frame_q].n) << info_q[base_frame_q].cfg.wide;

  // Pages go back when a frame ends. No message of a finished frame is read
  // again, because the output reads the decision buffer.
  always_comb begin
    page_end = '0;
    if (done_fire && (done_abort || done_bad_poly)) begin
      page_end[done_frame] = 1'b1;
    end
    if (assign_fire && aborted_q[ready_frame]) begin
      page_end[ready_frame] = 1'b1;
    end
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      if (slot_done[s]) begin
        page_end[slot_frame_q[s]] = 1'b1;
      end
      if (slot_done_old[s]) begin
        page_end[slot_old_frame_q[s]] = 1'b1;
      end
    end
  end

  spb_page_return #(
    .FRAMES(NUM_FRAMES)
  ) u_returns (
    .clk       (clk),
    .rst_n     (rst_n),
    .end_frames(page_end),
    .c2v_busy  (c2v_busy),
    .c2v_frame (c2v_frame),
    .pend      (page_pend),
    .free_valid(page_free_valid),
    .free_frame(page_free_frame)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        state_q[f] <= FRAME_FREE;
      end
      aborted_q  <= '0;
      rel_pend_q <= '0;
      mapped_q   <= '0;
    end else begin

      // Steps while staging, overridden by the ends below
      if (stage_fire && state_q[stage_head] == FRAME_CHAN_WAIT) begin
        state_q[stage_head] <= FRAME_FORMING;
      end
      if (done_fire && !done_abort && !done_bad_poly && state_q[done_frame] == FRAME_FORMING) begin
        state_q[done_frame] <= FRAME_STAGED;
      end

      if (job_fire && job_frame) begin
        state_q[free_frame]   <= FRAME_CHAN_WAIT;
        aborted_q[free_frame] <= job_aborted;
        mapped_q[free_frame]  <= 1'b0;
      end
      if (c2v_done_valid) begin
        mapped_q[c2v_done_frame] <= 1'b1;
      end
      if (done_fire && (done_abort || done_bad_poly)) begin
        state_q[done_frame]    <= FRAME_DONE;
        rel_pend_q[done_frame] <= 1'b1;
      end
      if (assign_fire) begin
        if (aborted_q[ready_frame]) begin
          state_q[ready_frame]    <= FRAME_DONE;
          rel_pend_q[ready_frame] <= 1'b1;
        end else begin
          state_q[ready_frame] <= FRAME_DECODE;
        end
      end
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (slot_done[s]) begin
          state_q[slot_frame_q[s]]    <= FRAME_DONE;
          rel_pend_q[slot_frame_q[s]] <= 1'b1;
        end
        if (slot_done_old[s]) begin
          state_q[slot_old_frame_q[s]]    <= FRAME_DONE;
          rel_pend_q[slot_old_frame_q[s]] <= 1'b1;
        end
      end
      if (frame_rel) begin
        for (int f = 0; f < NUM_FRAMES; f++) begin
          if (rel_pick[f]) begin
            rel_pend_q[f] <= 1'b0;
          end
        end
      end
      if (out_free && head_frame_job) begin
        state_q[head_frame] <= FRAME_FREE;
      end

      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (ord_abort_hit[i] && ord_frame_job_q[i]) begin
          aborted_q[ord_frame_q[i]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire && job_frame) begin
      info_q[free_frame].cfg.gf256   <= (job_hdr.m == M_GF256);
      info_q[free_frame].cfg.poly    <= job_hdr.poly;
      info_q[free_frame].cfg.nm      <= job_hdr.nm;
      info_q[free_frame].cfg.wide    <= (job_hdr.nm > NM_NARROW);
      info_q[free_frame].cfg.budget  <= job_hdr.budget;
      info_q[free_frame].cfg.offset  <= job_hdr.offset;
      info_q[free_frame].m           <= job_hdr.m;
      info_q[free_frame].copy        <= job.copy;
      info_q[free_frame].n           <= job_hdr.n;
      info_q[free_frame].mrows       <= job_hdr.mrows;
      info_q[free_frame].k           <= job_der.k;
      info_q[free_frame].edges       <= job_hdr.edges;
      info_q[free_frame].layers      <= job_der.layers;
      info_q[free_frame].iter_limit  <= job_hdr.iter_limit;
      pages_q[free_frame]            <= PAGE_CNT_W'((job_words + PAGE_ROUND) >> PAGE_SHIFT);
      chan_pages_q[free_frame]       <= PAGE_CNT_W'((chan_words + PAGE_ROUND) >> PAGE_SHIFT);
      status_q[free_frame]           <= ST_ABORTED;
      iters_q[free_frame]            <= '0;
      cause_q[free_frame]            <= CAUSE_NONE;
      llr_cause_q[free_frame]        <= CAUSE_NONE;
    end
    if (base_valid_q) begin
      info_q[base_frame_q].chan_base <= base_frame_words - base_chan_words;
    end
    if (llr_fire && llr_end && llr_abort && input_valid) begin
      llr_cause_q[input_frame] <= llr_cause;
    end
    if (done_fire) begin
      if (done_abort) begin
        status_q[done_frame] <= ST_ABORTED;
        cause_q[done_frame]  <= llr_cause_q[done_frame];
      end else if (done_bad_poly) begin
        status_q[done_frame] <= ST_BAD_PROFILE;
        cause_q[done_frame]  <= CAUSE_PROFILE_BAD;
      end
    end
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      if (slot_done[s]) begin
        status_q[slot_frame_q[s]] <= slot_status[s];
        iters_q[slot_frame_q[s]]  <= slot_iters[s];
        cause_q[slot_frame_q[s]]  <= CAUSE_NONE;
      end
      if (slot_done_old[s]) begin
        status_q[slot_old_frame_q[s]] <= slot_status[s];
        iters_q[slot_old_frame_q[s]]  <= slot_iters[s];
        cause_q[slot_old_frame_q[s]]  <= CAUSE_NONE;
      end
    end
  end

  // Frame width
  // The C2V write port's ready follows the word count of the frame that its tag
  // names, so the width of a frame never staged must be known after reset.
  logic [NUM_FRAMES-1:0] wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_q <= '0;
    end else if (job_fire && job_frame) begin
      wide_q[free_frame] <= (job_hdr.nm > NM_NARROW);
    end
  end

  always_comb begin
    frame_info = info_q;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      frame_info[f].cfg.wide = wide_q[f];
    end
  end

  // ---------------------------------------------------------------------------
  // Copy release, one per cycle
  // ---------------------------------------------------------------------------
  // A job without a frame (a bad or uncommitted profile) holds its reference
  // until its result leaves, and its release goes ahead of the frames'.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rel_q <= 1'b0;
    end else begin
      job_rel_q <= out_fire && !head_frame_job;
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      job_rel_copy_q <= ord_job_q[ord_head_q].copy;
    end
  end

  always_comb begin
    rel_pick = rel_pend_q & (~rel_pend_q + 1'b1);
    rel_copy = job_rel_copy_q;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (rel_pick[f] && !job_rel_q) begin
        rel_copy = info_q[f].copy;
      end
    end
  end

  assign frame_rel = (rel_pend_q != '0) && !job_rel_q;
  assign rel_valid = frame_rel || job_rel_q;

  // ---------------------------------------------------------------------------
  // Head of the job order
  // ---------------------------------------------------------------------------
  spb_job_t head_job;
  logic     head_aborted;

  assign head_job     = ord_job_q[ord_head_q];
  assign head_aborted = ord_aborted_q[ord_head_q];

  assign out_valid     = (ord_count_q != '0) && !head_started_q
                      && (!head_frame_job
                          || (state_q[head_frame] == FRAME_DONE && !rel_pend_q[head_frame]
                              && !page_pend[head_frame]));
  assign out_job       = head_job;
  assign out_has_frame = head_frame_job;
  assign out_frame     = head_frame;

  always_comb begin
    if (head_aborted) begin
      out_status = ST_ABORTED;
      out_iters  = '0;
      out_cause  = CAUSE_SW_ABORT;
    end else if (!head_frame_job) begin
      out_status = ST_BAD_PROFILE;
      out_iters  = '0;
      out_cause  = head_job.copy_cause;
    end else begin
      out_status = status_q[head_frame];
      out_iters  = iters_q[head_frame];
      out_cause  = cause_q[head_frame];
    end
  end

endmodule

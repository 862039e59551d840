// =============================================================================
// fv_page_alloc.sv : page allocator and page return at four pages
// =============================================================================

// The allocator and the frame table's page return at four pages and four
// frames. The frame table around them is free within its rules: a frame is
// accepted, asks for its groups at the head of the staging order, stages on
// its channel group, ends once staged, and is accepted again only after its
// pages went back. A C2V group may be dropped at any time and must be dropped
// while its frame returns its pages.
module fv_page_alloc (
  input logic       clk,
  input logic [3:0] accept,
  input logic [1:0] head_frame,
  input logic       head_valid,
  input logic [1:0] head_first,
  input logic [2:0] head_pages,
  input logic       take_grant,
  input logic [3:0] end_frames,
  input logic       drop
);

  localparam int PAGES = 4;
  localparam int FRAMES = 4;
  localparam int PAGE_BITS = 2;
  localparam int COUNT_BITS = 3;
  localparam int FRAME_BITS = 2;

  typedef enum logic [1:0] {
    LIFE_FREE   = 2'd0,
    LIFE_WAIT   = 2'd1,
    LIFE_STAGED = 2'd2,
    LIFE_ENDED  = 2'd3
  } life_e;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic start_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  assign rst_n = !start_q;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                  grant_valid;
  logic                  c2v_busy;
  logic [FRAME_BITS-1:0] c2v_frame;
  logic                  c2v_drop;
  logic                  c2v_done_valid;
  logic [FRAME_BITS-1:0] c2v_done_frame;
  logic                  free_valid;
  logic [FRAME_BITS-1:0] free_frame;
  logic [    FRAMES-1:0] pend;
  logic                  map_valid;
  logic [FRAME_BITS-1:0] map_frame;
  logic [ PAGE_BITS-1:0] map_index;
  logic [ PAGE_BITS-1:0] map_page;
  logic [    FRAMES-1:0] end_valid;
  logic                  grant_take;

  spb_page_return #(
    .FRAMES(FRAMES)
  ) u_returns (
    .clk       (clk),
    .rst_n     (rst_n),
    .end_frames(end_valid),
    .c2v_busy  (c2v_busy),
    .c2v_frame (c2v_frame),
    .pend      (pend),
    .free_valid(free_valid),
    .free_frame(free_frame)
  );

  spb_page_alloc #(
    .NUM_PAGES (PAGES),
    .PAGE_BITS (PAGE_BITS),
    .COUNT_BITS(COUNT_BITS),
    .FRAME_BITS(FRAME_BITS)
  ) u_pages (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (head_valid),
    .req_frame     (head_frame),
    .req_first     (head_first),
    .req_pages     (head_pages),
    .grant_valid   (grant_valid),
    .grant_take    (grant_take),
    .c2v_busy      (c2v_busy),
    .c2v_frame     (c2v_frame),
    .c2v_drop      (c2v_drop),
    .c2v_done_valid(c2v_done_valid),
    .c2v_done_frame(c2v_done_frame),
    .free_valid    (free_valid),
    .free_frame    (free_frame),
    .map_valid     (map_valid),
    .map_frame     (map_frame),
    .map_index     (map_index),
    .map_page      (map_page)
  );

  assign grant_take = take_grant && grant_valid;
  assign c2v_drop   = c2v_busy && (drop || pend[c2v_frame]);

  // ---------------------------------------------------------------------------
  // Frame table rules
  // ---------------------------------------------------------------------------
  life_e [FRAMES-1:0] life_q;
  logic               head_held_q;
  logic [FRAME_BITS-1:0] head_frame_q;
  logic [PAGE_BITS-1:0]  head_first_q;
  logic [COUNT_BITS-1:0] head_pages_q;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      end_valid[f] = end_frames[f] && life_q[f] == LIFE_STAGED;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life_q      <= '0;
      head_held_q <= 1'b0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (accept[f] && life_q[f] == LIFE_FREE) begin
          life_q[f] <= LIFE_WAIT;
        end
        if (end_valid[f]) begin
          life_q[f] <= LIFE_ENDED;
        end
      end
      if (grant_take) begin
        life_q[head_frame] <= LIFE_STAGED;
      end
      if (free_valid) begin
        life_q[free_frame] <= LIFE_FREE;
      end
      head_held_q  <= head_valid && !grant_take;
      head_frame_q <= head_frame;
      head_first_q <= head_first;
      head_pages_q <= head_pages;
    end
  end

  // The head of the staging order waits for its channel pages and holds
  always_comb begin
    if (rst_n) begin
      if (head_valid) begin
        assume (life_q[head_frame] == LIFE_WAIT);
        assume (head_pages != '0 && head_pages <= COUNT_BITS'(PAGES));
        assume (COUNT_BITS'(head_first) < head_pages);
      end
      if (head_held_q) begin
        assume (head_valid && head_frame == head_frame_q);
        assume (head_first == head_first_q && head_pages == head_pages_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pages held, from the table writes
  // ---------------------------------------------------------------------------
  // A page is held from its table write until its frame's release is sent.
  logic [PAGES-1:0]                 held_q;
  logic [PAGES-1:0][FRAME_BITS-1:0] holder_q;
  logic                             c2v_open_q;
  logic [FRAME_BITS-1:0]            c2v_owner_q;
  logic                             take_c2v_q;
  logic [FRAME_BITS-1:0]            take_frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= '0;
      holder_q   <= '0;
      c2v_open_q <= 1'b0;
      take_c2v_q <= 1'b0;
    end else begin
      for (int p = 0; p < PAGES; p++) begin
        if (free_valid && held_q[p] && holder_q[p] == free_frame) begin
          held_q[p] <= 1'b0;
        end
      end
      if (map_valid) begin
        held_q[map_page]   <= 1'b1;
        holder_q[map_page] <= map_frame;
      end

      // The C2V group of the frame granted last is open until it is mapped
      // or dropped
      if (grant_take && head_first != '0) begin
        c2v_open_q  <= 1'b1;
        c2v_owner_q <= head_frame;
      end else if (c2v_done_valid || c2v_drop) begin
        c2v_open_q <= 1'b0;
      end
      take_c2v_q   <= c2v_open_q && !c2v_drop;
      take_frame_q <= c2v_open_q ? c2v_owner_q : head_frame;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // No page is owned by two frames
  fv_one_owner: assert property (@(posedge clk) !rst_n || !map_valid || !held_q[map_page]);

  // Pages go back only from an ended frame whose C2V group is not served
  fv_return_ended: assert property (@(posedge clk) !rst_n || !free_valid || life_q[free_frame] == LIFE_ENDED);
  fv_return_not_served: assert property (@(posedge clk) !rst_n || !free_valid || !c2v_busy || free_frame != c2v_frame);

  // Groups in job order: no frame stages while the C2V group before it is
  // open, and every page goes to the open C2V group or to the head
  fv_stage_order: assert property (@(posedge clk) !rst_n || !grant_take || !c2v_open_q);
  fv_take_order: assert property (@(posedge clk) !rst_n || !map_valid || map_frame == take_frame_q);
  fv_c2v_frame: assert property (@(posedge clk) !rst_n || !c2v_busy || (c2v_open_q && c2v_frame == c2v_owner_q));

  // A frame is mapped once, as the frame of its open C2V group or at its grant
  fv_mapped_frame: assert property (@(posedge clk)
    !rst_n || !c2v_done_valid || (c2v_open_q ? c2v_done_frame == c2v_owner_q : grant_take && c2v_done_frame == head_frame));

  // ---------------------------------------------------------------------------
  // Lemmas for the induction
  // ---------------------------------------------------------------------------
  logic [6:0] lemma;

  always_comb begin
    lemma = '1;
    for (int p = 0; p < PAGES; p++) begin
      if (held_q[p] != (!u_pages.free_map_q[p] && !(map_valid && map_page == PAGE_BITS'(p))
                        && !(u_pages.release_valid_q && u_pages.release_frame_q == u_pages.owner_q[p]))) begin
        lemma[0] = 1'b0;
      end
      if (held_q[p] && holder_q[p] != u_pages.owner_q[p]) begin
        lemma[1] = 1'b0;
      end
      if (held_q[p] && life_q[holder_q[p]] == LIFE_FREE) begin
        lemma[2] = 1'b0;
      end
    end
    if (map_valid && (u_pages.free_map_q[map_page] || u_pages.owner_q[map_page] != map_frame)) begin
      lemma[3] = 1'b0;
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (pend[f] != (life_q[f] == LIFE_ENDED)) begin
        lemma[4] = 1'b0;
      end
    end
    if (c2v_open_q && life_q[c2v_owner_q] == LIFE_FREE) begin
      lemma[5] = 1'b0;
    end
    if (c2v_open_q != c2v_busy) begin
      lemma[6] = 1'b0;
    end
  end

  fv_lemma_held: assert property (@(posedge clk) !rst_n || lemma[0]);
  fv_lemma_holder: assert property (@(posedge clk) !rst_n || lemma[1]);
  fv_lemma_holder_live: assert property (@(posedge clk) !rst_n || lemma[2]);
  fv_lemma_map: assert property (@(posedge clk) !rst_n || lemma[3]);
  fv_lemma_pend: assert property (@(posedge clk) !rst_n || lemma[4]);
  fv_lemma_c2v_live: assert property (@(posedge clk) !rst_n || lemma[5]);
  fv_lemma_c2v_open: assert property (@(posedge clk) !rst_n || lemma[6]);

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  fv_cover_drop: cover property (@(posedge clk) rst_n && c2v_drop);
  fv_cover_mapped: cover property (@(posedge clk) rst_n && c2v_done_valid && c2v_open_q);
  fv_cover_return_served: cover property (@(posedge clk) rst_n && free_valid && c2v_busy);

endmodule

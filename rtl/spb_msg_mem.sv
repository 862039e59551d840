// =============================================================================
// spb_msg_mem.sv : banked message memory with request queues
// =============================================================================

module spb_msg_mem
  import spb_pkg::*;
#(
  parameter int NUM_RD    = 8,
  parameter int NUM_WR    = 9,
  parameter int ROB_DEPTH = 8,
  parameter int IN_DEPTH  = 2,
  parameter int BANK_Q    = 2,
  parameter int WR_USER_W = 4
) (
  input logic clk,
  input logic rst_n,

  // Read requesters
  input  logic [NUM_RD-1:0]               rd_req_valid,
  output logic [NUM_RD-1:0]               rd_req_ready,
  input  logic [NUM_RD-1:0][MSG_VA_W-1:0] rd_req_addr,

  output logic          [NUM_RD-1:0] rd_rsp_valid,
  input  logic          [NUM_RD-1:0] rd_rsp_ready,
  output spb_msg_word_t [NUM_RD-1:0] rd_rsp_data,

  // Write requesters
  input  logic          [NUM_WR-1:0]                wr_req_valid,
  output logic          [NUM_WR-1:0]                wr_req_ready,
  input  logic          [NUM_WR-1:0][ MSG_VA_W-1:0] wr_req_addr,
  input  spb_msg_word_t [NUM_WR-1:0]                wr_req_data,
  input  logic          [NUM_WR-1:0][WR_USER_W-1:0] wr_req_user,

  // A write is done once it holds its place in the bank queue
  output logic [NUM_WR-1:0]                wr_done,
  output logic [NUM_WR-1:0][WR_USER_W-1:0] wr_done_user,

  // Page table writes
  input logic                  map_valid,
  input logic [   FRAME_W-1:0] map_frame,
  input logic [MSG_PAGE_W-1:0] map_index,
  input logic [MSG_PAGE_W-1:0] map_page
);

  localparam int NUM_REQ = NUM_RD + NUM_WR;
  localparam int ID_W = $clog2(NUM_REQ);
  localparam int SLOT_W_R = (ROB_DEPTH > 1) ? $clog2(ROB_DEPTH) : 1;
  localparam int ROB_CW = $clog2(ROB_DEPTH + 1);
  localparam int BANK_W = $clog2(MSG_BANKS);
  localparam int SUB_RAMS = MSG_BANK_DEPTH / MSG_PAGE_WORDS;
  localparam int SUB_W = $clog2(SUB_RAMS);
  localparam int SUB_AW = MSG_BANK_AW - SUB_W;

  localparam logic [SLOT_W_R-1:0] ROB_LAST = SLOT_W_R'(ROB_DEPTH - 1);
  localparam logic [ROB_CW-1:0] ROB_FULL = ROB_CW'(ROB_DEPTH);

  typedef struct packed {
    logic                   we;
    logic [MSG_BANK_AW-1:0] row;
    logic [BANK_W-1:0]      bank;
    spb_msg_word_t          data;
    logic [ID_W-1:0]        id;
    logic [SLOT_W_R-1:0]    slot;
    logic [WR_USER_W-1:0]   user;
  } mem_req_t;

  typedef struct packed {
    logic                   we;
    logic [MSG_BANK_AW-1:0] row;
    spb_msg_word_t          data;
    logic [ID_W-1:0]        id;
    logic [SLOT_W_R-1:0]    slot;
  } bank_req_t;

  // ---------------------------------------------------------------------------
  // Page table
  // ---------------------------------------------------------------------------
  // Page i of frame f lies on physical page table_q[f][i]. The table stays in
  // registers with one select per requester: it holds 1,280 bits, below the
  // macro threshold, and all requesters translate in the same cycle.
  logic [MSG_PAGE_W-1:0] table_q[NUM_FRAMES][MSG_PAGES];

  always_ff @(posedge clk) begin
    if (map_valid) begin
      table_q[map_frame][map_index] <= map_page;
    end
  end

  // Addresses of the requesters, translated before they are queued
  logic [NUM_REQ-1:0][MSG_VA_W-1:0]   in_addr;
  logic [NUM_REQ-1:0][MSG_PAGE_W-1:0] in_page;
  logic [NUM_REQ-1:0]                 obs_push;

  for (genvar q = 0; q < NUM_REQ; q++) begin : g_translate
    if (q < NUM_RD) begin : g_rd
      assign in_addr[q] = rd_req_addr[q];
    end else begin : g_wr
      assign in_addr[q] = wr_req_addr[q-NUM_RD];
    end
    assign in_page[q] = table_q[in_addr[q][MSG_VA_W-1:MSG_AW]][in_addr[q][MSG_AW-1:MSG_PAGE_AW]];
  end

  // ---------------------------------------------------------------------------
  // Requester input queues
  // ---------------------------------------------------------------------------
  mem_req_t [NUM_REQ-1:0] head;
  logic     [NUM_REQ-1:0] head_valid;
  logic     [NUM_REQ-1:0] head_pop;

  logic [NUM_RD-1:0][SLOT_W_R-1:0] rob_tail_q;
  logic [NUM_RD-1:0][SLOT_W_R-1:0] rob_head_q;
  logic [NUM_RD-1:0][ROB_CW-1:0]   rob_count_q;
  logic [NUM_RD-1:0]               rd_in_ready;

  function automatic logic [SLOT_W_R-1:0] rob_next(input logic [SLOT_W_R-1:0] ptr);
    if (ptr == ROB_LAST) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd_in
    localparam logic [ID_W-1:0] ID = ID_W'(r);

    mem_req_t push_entry;

    always_comb begin
      push_entry      = '0;
      push_entry.we   = 1'b0;
      push_entry.row  = {in_page[r], rd_req_addr[r][MSG_PAGE_AW-1:BANK_W]};
      push_entry.bank = rd_req_addr[r][BANK_W-1:0];
      push_entry.id   = ID;
      push_entry.slot = rob_tail_q[r];
    end

    assign rd_req_ready[r] = rd_in_ready[r] && (rob_count_q[r] != ROB_FULL);
    assign obs_push[r]     = rd_req_valid[r] && rd_req_ready[r];

    spb_core_fifo #(
      .T    (mem_req_t),
      .DEPTH(IN_DEPTH)
    ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(rd_req_valid[r] && rd_req_ready[r]),
      .push_ready(rd_in_ready[r]),
      .push_data (push_entry),
      .pop_valid (head_valid[r]),
      .pop_ready (head_pop[r]),
      .pop_data  (head[r])
    );
  end

  for (genvar w = 0; w < NUM_WR; w++) begin : g_wr_in
    localparam logic [ID_W-1:0] ID = ID_W'(NUM_RD + w);

    mem_req_t push_entry;

    always_comb begin
      push_entry      = '0;
      push_entry.we   = 1'b1;
      push_entry.row  = {in_page[NUM_RD+w], wr_req_addr[w][MSG_PAGE_AW-1:BANK_W]};
      push_entry.bank = wr_req_addr[w][BANK_W-1:0];
      push_entry.data = wr_req_data[w];
      push_entry.id   = ID;
      push_entry.user = wr_req_user[w];
    end

    spb_core_fifo #(
      .T    (mem_req_t),
      .DEPTH(IN_DEPTH)
    ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(wr_req_valid[w]),
      .push_ready(wr_req_ready[w]),
      .push_data (push_entry),
      .pop_valid (head_valid[NUM_RD+w]),
      .pop_ready (head_pop[NUM_RD+w]),
      .pop_data  (head[NUM_RD+w])
    );

    assign obs_push[NUM_RD+w] = wr_req_valid[w] && wr_req_ready[w];
    assign wr_done[w]        = head_pop[NUM_RD+w];
    assign wr_done_user[w] = head[NUM_RD+w].user;
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration and queues
  // ---------------------------------------------------------------------------
  logic [MSG_BANKS-1:0][NUM_REQ-1:0] bank_grant;
  logic [MSG_BANKS-1:0]              ram_read_q1;
  logic [MSG_BANKS-1:0][ID_W-1:0]    ram_id_q1;
  logic [MSG_BANKS-1:0][SLOT_W_R-1:0] ram_slot_q1;
  spb_msg_word_t [MSG_BANKS-1:0]     ram_rdata_q1;

  always_comb begin
    head_pop = '0;
    for (int b = 0; b < MSG_BANKS; b++) begin
      head_pop = head_pop | bank_grant[b];
    end
  end

  for (genvar b = 0; b < MSG_BANKS; b++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK = BANK_W'(b);

    logic [NUM_REQ-1:0] request;
    logic [NUM_REQ-1:0] masked;
    logic [NUM_REQ-1:0] pick_from;
    logic [NUM_REQ-1:0] prio_q;
    logic               queue_ready;
    bank_req_t          grant_entry;
    logic               queue_valid;
    bank_req_t          queue_head;
    logic [SUB_RAMS-1:0] sub_req;
    logic [SUB_W-1:0]   sub_sel_q1;
    spb_msg_word_t [SUB_RAMS-1:0] sub_rdata;

    // Round robin over the requesters whose head targets this bank
    always_comb begin
      for (int r = 0; r < NUM_REQ; r++) begin
        request[r] = head_valid[r] && (head[r].bank == BANK) && queue_ready;
      end
      masked        = request & prio_q;
      pick_from     = (masked != '0) ? masked : request;
      bank_grant[b] = pick_from & (~pick_from + 1'b1);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prio_q <= '1;
      end else if (bank_grant[b] != '0) begin
        prio_q <= ~((bank_grant[b] << 1) - 1'b1);
      end
    end

    always_comb begin
      grant_entry = '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        if (bank_grant[b][r]) begin
          grant_entry.we   = grant_entry.we | head[r].we;
          grant_entry.row  = grant_entry.row | head[r].row;
          grant_entry.data = grant_entry.data | head[r].data;
          grant_entry.id   = grant_entry.id | head[r].id;
          grant_entry.slot = grant_entry.slot | head[r].slot;
        end
      end
    end

    spb_core_fifo #(
      .T    (bank_req_t),
      .DEPTH(BANK_Q)
    ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(bank_grant[b] != '0),
      .push_ready(queue_ready),
      .push_data (grant_entry),
      .pop_valid (queue_valid),
      .pop_ready (1'b1),
      .pop_data  (queue_head)
    );

    // Four 256-word RAMs per bank
    for (genvar s = 0; s < SUB_RAMS; s++) begin : g_sub
      localparam logic [SUB_W-1:0] SUB = SUB_W'(s);

      assign sub_req[s] = queue_valid && (queue_head.row[MSG_BANK_AW-1:SUB_AW] == SUB);

      spb_ram #(
        .DEPTH(MSG_PAGE_WORDS),
        .WIDTH(MSG_WORD_W)
      ) u_ram (
        .clk  (clk),
        .req  (sub_req[s]),
        .we   (queue_head.we),
        .addr (queue_head.row[SUB_AW-1:0]),
        .wdata(queue_head.data),
        .rdata(sub_rdata[s])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_q1[b] <= 1'b0;
      end else begin
        ram_read_q1[b] <= queue_valid && !queue_head.we;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_valid) begin
        ram_id_q1[b]   <= queue_head.id;
        ram_slot_q1[b] <= queue_head.slot;
        sub_sel_q1     <= queue_head.row[MSG_BANK_AW-1:SUB_AW];
      end
    end

    assign ram_rdata_q1[b] = sub_rdata[sub_sel_q1];
  end

  // ---------------------------------------------------------------------------
  // Reorder buffers
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RD; r++) begin : g_rob
    localparam logic [ID_W-1:0] ID = ID_W'(r);

    spb_msg_word_t            rob_data_q [ROB_DEPTH];
    logic [ROB_DEPTH-1:0]     rob_full_q;
    logic [ROB_DEPTH-1:0]     fill;
    spb_msg_word_t [ROB_DEPTH-1:0] fill_data;
    logic                     alloc;
    logic                     release_head;

    assign alloc        = rd_req_valid[r] && rd_req_ready[r];
    assign release_head = rd_rsp_valid[r] && rd_rsp_ready[r];

    always_comb begin
      fill      = '0;
      fill_data = '0;
      for (int k = 0; k < ROB_DEPTH; k++) begin
        for (int b = 0; b < MSG_BANKS; b++) begin
          if (ram_read_q1[b] && (ram_id_q1[b] == ID) && (ram_slot_q1[b] == SLOT_W_R'(unsigned'(k)))) begin
            fill[k]      = 1'b1;
            fill_data[k] = fill_data[k] | ram_rdata_q1[b];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_tail_q[r]  <= '0;
        rob_head_q[r]  <= '0;
        rob_count_q[r] <= '0;
        rob_full_q     <= '0;
      end else begin
        if (alloc) begin
          rob_tail_q[r] <= rob_next(rob_tail_q[r]);
        end
        if (release_head) begin
          rob_head_q[r] <= rob_next(rob_head_q[r]);
        end
        if (alloc && !release_head) begin
          rob_count_q[r] <= rob_count_q[r] + 1'b1;
        end else if (release_head && !alloc) begin
          rob_count_q[r] <= rob_count_q[r] - 1'b1;
        end
        for (int k = 0; k < ROB_DEPTH; k++) begin
          if (fill[k]) begin
            rob_full_q[k] <= 1'b1;
          end else if (release_head && (rob_head_q[r] == SLOT_W_R'(unsigned'(k)))) begin
            rob_full_q[k] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < ROB_DEPTH; k++) begin
        if (fill[k]) begin
          rob_data_q[k] <= fill_data[k];
        end
      end
    end

    assign rd_rsp_valid[r] = rob_full_q[rob_head_q[r]];
    assign rd_rsp_data[r]  = rob_data_q[rob_head_q[r]];
  end

endmodule

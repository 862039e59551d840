// =============================================================================
// spb_msg_mem.sv : banked message memory with request queues
// =============================================================================

module spb_msg_mem
  import spb_pkg::*;
#(
  parameter int NUM_RD    = 8,
  parameter int NUM_WR    = 9,
  parameter int SLOT_RD   = NUM_RD,
  parameter int SLOT_WR   = NUM_WR - 1,
  parameter int RD_CREDIT = 8,
  parameter int IN_DEPTH  = 2,
  parameter int WR_USER_W = spb_core_pkg::WR_USER_W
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

  // A write is done in the cycle its bank grants it
  output logic [NUM_WR-1:0]                wr_done,
  output logic [NUM_WR-1:0][WR_USER_W-1:0] wr_done_user,

  // Page table writes
  input logic                  map_valid,
  input logic [   FRAME_W-1:0] map_frame,
  input logic [MSG_PAGE_W-1:0] map_index,
  input logic [MSG_PAGE_W-1:0] map_page,

  // Frames of the decoding slots, with the sealed frame still draining
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] sealed_frame
);

  localparam int NUM_REQ = NUM_RD + NUM_WR;
  localparam int BANK_W = $clog2(MSG_BANKS);
  localparam int SUB_RAMS = MSG_BANK_DEPTH / MSG_PAGE_WORDS;
  localparam int SUB_W = $clog2(SUB_RAMS);
  localparam int SUB_AW = MSG_BANK_AW - SUB_W;
  localparam int ROWS = 2 * NUM_DEC_SLOTS;
  localparam int CREDIT_W = $clog2(RD_CREDIT + 1);

  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(RD_CREDIT);

  typedef struct packed {
    logic                   we;
    logic [MSG_BANK_AW-1:0] row;
    logic [BANK_W-1:0]      bank;
    spb_msg_word_t          data;
    logic [WR_USER_W-1:0]   user;
  } mem_req_t;

  typedef struct packed {
    logic                   we;
    logic [MSG_BANK_AW-1:0] row;
    spb_msg_word_t          data;
  } bank_req_t;

  // ---------------------------------------------------------------------------
  // Page table
  // ---------------------------------------------------------------------------
  // Page i of frame f lies on physical page table_q[f][i]. The table holds
  // 1,280 bits, below the macro threshold, and every requester translates in
  // the same cycle, so it stays in registers.
  logic [MSG_PAGE_W-1:0] table_q[NUM_FRAMES][MSG_PAGES];

  always_ff @(posedge clk) begin
    if (map_valid) begin
      table_q[map_frame][map_index] <= map_page;
    end
  end

  // Rows of the slot frames
  logic [ROWS-1:0][FRAME_W-1:0] row_frame;
  logic [MSG_PAGE_W-1:0]        row_page  [ROWS][MSG_PAGES];

  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_row_frame
    assign row_frame[s]               = slot_frame[s];
    assign row_frame[NUM_DEC_SLOTS+s] = sealed_frame[s];
  end

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      for (int i = 0; i < MSG_PAGES; i++) begin
        row_page[k][i] = table_q[row_frame[k]][i];
      end
    end
  end

  // Translation at every requester
  logic [NUM_REQ-1:0][MSG_VA_W-1:0]   in_addr;
  logic [NUM_REQ-1:0][MSG_PAGE_W-1:0] in_page;
  logic [NUM_REQ-1:0]                 obs_push;

  for (genvar q = 0; q < NUM_REQ; q++) begin : g_translate
    localparam bit SLOT_ONLY = (q < SLOT_RD) || ((q >= NUM_RD) && (q < NUM_RD + SLOT_WR));

    logic [   FRAME_W-1:0] frame;
    logic [MSG_PAGE_W-1:0] index;

    if (q < NUM_RD) begin : g_rd
      assign in_addr[q] = rd_req_addr[q];
    end else begin : g_wr
      assign in_addr[q] = wr_req_addr[q-NUM_RD];
    end

    assign frame = in_addr[q][MSG_VA_W-1:MSG_AW];
    assign index = in_addr[q][MSG_AW-1:MSG_PAGE_AW];

    // Rows that share a frame hold the same pages, so every matching row is
    // merged without a priority.
    if (SLOT_ONLY) begin : g_slot
      always_comb begin
        in_page[q] = '0;
        for (int k = 0; k < ROWS; k++) begin
          if (frame == row_frame[k]) begin
            in_page[q] = in_page[q] | row_page[k][index];
          end
        end
      end
    end else begin : g_full
      assign in_page[q] = table_q[frame][index];
    end
  end

  // ---------------------------------------------------------------------------
  // Requester input queues
  // ---------------------------------------------------------------------------
  mem_req_t [NUM_REQ-1:0] head;
  logic     [NUM_REQ-1:0] head_valid;
  logic     [NUM_REQ-1:0] head_pop;

  logic [NUM_RD-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_RD-1:0]               rd_in_ready;

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd_in
    mem_req_t push_entry;

    always_comb begin
      push_entry      = '0;
      push_entry.we   = 1'b0;
      push_entry.row  = {in_page[r], rd_req_addr[r][MSG_PAGE_AW-1:BANK_W]};
      push_entry.bank = rd_req_addr[r][BANK_W-1:0];
    end

    assign rd_req_ready[r] = rd_in_ready[r] && (credit_q[r] != CREDIT_FULL);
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
    mem_req_t push_entry;

    always_comb begin
      push_entry      = '0;
      push_entry.we   = 1'b1;
      push_entry.row  = {in_page[NUM_RD+w], wr_req_addr[w][MSG_PAGE_AW-1:BANK_W]};
      push_entry.bank = wr_req_addr[w][BANK_W-1:0];
      push_entry.data = wr_req_data[w];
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
    assign wr_done[w]         = head_pop[NUM_RD+w];
    assign wr_done_user[w]    = head[NUM_RD+w].user;
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration and access
  // ---------------------------------------------------------------------------
  logic          [MSG_BANKS-1:0][NUM_REQ-1:0] bank_grant;
  spb_msg_word_t [MSG_BANKS-1:0]              bank_rdata_q1;

  always_comb begin
    head_pop = '0;
    for (int b = 0; b < MSG_BANKS; b++) begin
      head_pop = head_pop | bank_grant[b];
    end
  end

  for (genvar b = 0; b < MSG_BANKS; b++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK = BANK_W'(b);

    logic          [NUM_REQ-1:0]  request;
    logic          [NUM_REQ-1:0]  masked;
    logic          [NUM_REQ-1:0]  pick_from;
    logic          [NUM_REQ-1:0]  prio_q;
    bank_req_t                    grant_entry;
    logic                         access_valid_q;
    bank_req_t                    access_q;
    logic          [SUB_RAMS-1:0] sub_req;
    logic          [   SUB_W-1:0] sub_sel_q1;
    spb_msg_word_t [SUB_RAMS-1:0] sub_rdata;

    // Round robin over the requesters whose head targets this bank
    always_comb begin
      for (int r = 0; r < NUM_REQ; r++) begin
        request[r] = head_valid[r] && (head[r].bank == BANK);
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
        end
      end
    end

    // The access register goes to the RAM in the cycle after the grant and is
    // never held, so one register takes the place of a bank queue.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        access_valid_q <= 1'b0;
      end else begin
        access_valid_q <= (bank_grant[b] != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (bank_grant[b] != '0) begin
        access_q <= grant_entry;
      end
    end

    // Four 256-word RAMs per bank
    for (genvar s = 0; s < SUB_RAMS; s++) begin : g_sub
      localparam logic [SUB_W-1:0] SUB = SUB_W'(s);

      assign sub_req[s] = access_valid_q && (access_q.row[MSG_BANK_AW-1:SUB_AW] == SUB);

      spb_ram #(
        .DEPTH(MSG_PAGE_WORDS),
        .WIDTH(MSG_WORD_W)
      ) u_ram (
        .clk  (clk),
        .req  (sub_req[s]),
        .we   (access_q.we),
        .addr (access_q.row[SUB_AW-1:0]),
        .wdata(access_q.data),
        .rdata(sub_rdata[s])
      );
    end

    always_ff @(posedge clk) begin
      if (access_valid_q) begin
        sub_sel_q1 <= access_q.row[MSG_BANK_AW-1:SUB_AW];
      end
    end

    assign bank_rdata_q1[b] = sub_rdata[sub_sel_q1];
  end

  // ---------------------------------------------------------------------------
  // Read responses
  // ---------------------------------------------------------------------------
  // A read returns exactly two cycles after its grant, and a reader is granted
  // at most once per cycle in request order, so responses only need the bank
  // of each grant and a FIFO. The credit bounds the reads between acceptance
  // and delivery, so the FIFO never overflows.
  logic [NUM_RD-1:0] obs_rsp_push;
  logic [NUM_RD-1:0] obs_rsp_room;

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rsp
    logic              alloc;
    logic              release_head;
    logic              grant_valid_q;
    logic [BANK_W-1:0] grant_bank_q;
    logic              grant_valid_q1;
    logic [BANK_W-1:0] grant_bank_q1;

    assign alloc        = rd_req_valid[r] && rd_req_ready[r];
    assign release_head = rd_rsp_valid[r] && rd_rsp_ready[r];

    // Read credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[r] <= '0;
      end else if (alloc && !release_head) begin
        credit_q[r] <= credit_q[r] + 1'b1;
      end else if (release_head && !alloc) begin
        credit_q[r] <= credit_q[r] - 1'b1;
      end
    end

    // Bank tag of each grant
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_valid_q  <= 1'b0;
        grant_valid_q1 <= 1'b0;
      end else begin
        grant_valid_q  <= head_pop[r];
        grant_valid_q1 <= grant_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (head_pop[r]) begin
        grant_bank_q <= head[r].bank;
      end
      if (grant_valid_q) begin
        grant_bank_q1 <= grant_bank_q;
      end
    end

    assign obs_rsp_push[r] = grant_valid_q1;

    spb_core_fifo #(
      .T    (spb_msg_word_t),
      .DEPTH(RD_CREDIT)
    ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(grant_valid_q1),
      .push_ready(obs_rsp_room[r]),
      .push_data (bank_rdata_q1[grant_bank_q1]),
      .pop_valid (rd_rsp_valid[r]),
      .pop_ready (rd_rsp_ready[r]),
      .pop_data  (rd_rsp_data[r])
    );
  end

endmodule

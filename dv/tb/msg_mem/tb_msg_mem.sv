// =============================================================================
// tb_msg_mem.sv : message memory ordering and data testbench
// =============================================================================

module tb_msg_mem;
  import spb_pkg::*;

  localparam int NUM_RD    = 8;
  localparam int NUM_WR    = 9;
  localparam int WR_USER_W = 4;
  localparam int ADDRS     = 384;
  localparam int CYCLES    = 40000;
  localparam int WATCHDOG  = 60000;
  localparam int SLOT_WR   = NUM_WR - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic          [NUM_RD-1:0]             rd_req_valid;
  logic          [NUM_RD-1:0]             rd_req_ready;
  logic          [NUM_RD-1:0][MSG_VA_W-1:0] rd_req_addr;
  logic          [NUM_RD-1:0]             rd_rsp_valid;
  logic          [NUM_RD-1:0]             rd_rsp_ready;
  spb_msg_word_t [NUM_RD-1:0]             rd_rsp_data;
  logic          [NUM_WR-1:0]             wr_req_valid;
  logic          [NUM_WR-1:0]             wr_req_ready;
  logic          [NUM_WR-1:0][MSG_VA_W-1:0] wr_req_addr;
  spb_msg_word_t [NUM_WR-1:0]             wr_req_data;
  logic          [NUM_WR-1:0][WR_USER_W-1:0] wr_req_user;
  logic          [NUM_WR-1:0]             wr_done;
  logic          [NUM_WR-1:0][WR_USER_W-1:0] wr_done_user;
  logic                                      map_valid;
  logic          [FRAME_W-1:0]               map_frame;
  logic          [MSG_PAGE_W-1:0]            map_index;
  logic          [MSG_PAGE_W-1:0]            map_page;
  logic          [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame;
  logic          [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] sealed_frame;

  spb_msg_mem #(
    .NUM_RD    (NUM_RD),
    .NUM_WR    (NUM_WR),
    .WR_USER_W (WR_USER_W)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_addr  (rd_req_addr),
    .rd_rsp_valid (rd_rsp_valid),
    .rd_rsp_ready (rd_rsp_ready),
    .rd_rsp_data  (rd_rsp_data),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_addr  (wr_req_addr),
    .wr_req_data  (wr_req_data),
    .wr_req_user  (wr_req_user),
    .wr_done      (wr_done),
    .wr_done_user (wr_done_user),
    .map_valid    (map_valid),
    .map_frame    (map_frame),
    .map_index    (map_index),
    .map_page     (map_page),
    .slot_frame   (slot_frame),
    .sealed_frame(sealed_frame)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Physical page p holds page page_index[p] of frame page_frame[p]
  int page_frame [MSG_PAGES];
  int page_index [MSG_PAGES];
  int map_next = 0;

  logic [MSG_VA_W-1:0] addr_set [ADDRS];
  spb_msg_word_t     ref_mem  [ADDRS];
  bit                written  [ADDRS];
  int                pend_wr  [ADDRS];
  int                pend_rd  [ADDRS];

  int            wr_index_q [NUM_WR][$];
  spb_msg_word_t wr_data_q  [NUM_WR][$];
  int            wr_user_q  [NUM_WR][$];
  spb_msg_word_t rd_exp_q   [NUM_RD][$];
  int            rd_index_q [NUM_RD][$];
  int            rd_index   [NUM_RD];
  int            wr_index   [NUM_WR];
  int            wr_count   [NUM_WR];

  int cycle = 0;
  int errors = 0;
  int reads_done = 0;
  int writes_done = 0;
  int phase_fill = 1;
  int fill_count = 0;
  bit fill_taken [ADDRS];
  bit slot_hit [NUM_FRAMES];
  int load_pct = 100;

  function automatic spb_msg_word_t random_word();
    spb_msg_word_t x;
    for (int i = 0; i < MSG_WORD_W / 32; i++) begin
      x[i*32 +: 32] = $urandom;
    end
    return x;
  endfunction

  // Readers and all writers but the last address only the slot frames
  function automatic bit may_address(input bit slot_only, input int k);
    return !slot_only || slot_hit[addr_set[k][MSG_VA_W-1:MSG_AW]];
  endfunction

  function automatic int pick_read();
    for (int t = 0; t < 8; t++) begin
      int k = $urandom_range(ADDRS - 1);
      if (may_address(1'b1, k) && written[k] && pend_wr[k] == 0) return k;
    end
    return -1;
  endfunction

  function automatic int pick_write(input bit slot_only);
    for (int t = 0; t < 8; t++) begin
      int k = $urandom_range(ADDRS - 1);
      if (may_address(slot_only, k) && pend_wr[k] == 0 && pend_rd[k] == 0) return k;
    end
    return -1;
  endfunction

  function automatic int pick_fill(input bit slot_only);
    for (int k = 0; k < ADDRS; k++) begin
      if (!fill_taken[k] && may_address(slot_only, k)) return k;
    end
    return -1;
  endfunction

  initial begin
    int k;
    for (int p = 0; p < MSG_PAGES; p++) begin
      bit fresh;
      page_frame[p] = $urandom_range(NUM_FRAMES - 1);
      do begin
        fresh = 1;
        page_index[p] = $urandom_range(MSG_PAGES - 1);
        for (int j = 0; j < p; j++) begin
          if (page_frame[j] == page_frame[p] && page_index[j] == page_index[p]) fresh = 0;
        end
      end while (!fresh);
    end
    for (int i = 0; i < ADDRS; i++) begin
      bit fresh;
      do begin
        automatic int p = $urandom_range(MSG_PAGES - 1);
        fresh = 1;
        addr_set[i] = {FRAME_W'(page_frame[p]), MSG_PAGE_W'(page_index[p]), MSG_PAGE_AW'($urandom_range(MSG_PAGE_WORDS - 1))};
        for (int j = 0; j < i; j++) begin
          if (addr_set[j] == addr_set[i]) fresh = 0;
        end
      end while (!fresh);
      written[i] = 0;
      fill_taken[i] = 0;
      pend_wr[i] = 0;
      pend_rd[i] = 0;
    end
    rd_req_valid = '0;
    wr_req_valid = '0;
    rd_rsp_ready = '0;
    rd_req_addr  = '0;
    wr_req_addr  = '0;
    wr_req_data  = '0;
    wr_req_user  = '0;
    map_valid    = 1'b0;
    map_frame    = '0;
    map_index    = '0;
    map_page     = '0;

    // Slot frames drawn with repeats, so some rows share a frame
    for (int f = 0; f < NUM_FRAMES; f++) slot_hit[f] = 0;
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      slot_frame[s]     = FRAME_W'($urandom_range(NUM_FRAMES - 1));
      sealed_frame[s] = FRAME_W'($urandom_range(NUM_FRAMES - 1));
      slot_hit[slot_frame[s]]     = 1;
      slot_hit[sealed_frame[s]] = 1;
    end
    for (int r = 0; r < NUM_RD; r++) rd_index[r] = -1;
    for (int w = 0; w < NUM_WR; w++) begin
      wr_index[w] = -1;
      wr_count[w] = 0;
    end
    k = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Drivers and checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && map_next < MSG_PAGES) begin
      // Page table first, one page per cycle
      map_valid <= 1'b1;
      map_frame <= FRAME_W'(page_frame[map_next]);
      map_index <= MSG_PAGE_W'(page_index[map_next]);
      map_page  <= MSG_PAGE_W'(map_next);
      map_next++;
    end else if (rst_n) begin
      map_valid <= 1'b0;
      cycle++;

      // Completed writes update the reference
      for (int w = 0; w < NUM_WR; w++) begin
        if (wr_done[w]) begin
          int idx;
          if (wr_index_q[w].size() == 0) begin
            $display("FAIL msg_mem: write done without a request on writer %0d", w);
            errors++;
          end else begin
            idx = wr_index_q[w].pop_front();
            ref_mem[idx] = wr_data_q[w].pop_front();
            if (int'(wr_done_user[w]) != wr_user_q[w].pop_front()) begin
              $display("FAIL msg_mem: writer %0d done out of order", w);
              errors++;
            end
            written[idx] = 1;
            pend_wr[idx]--;
            writes_done++;
          end
        end
      end

      // Read responses
      for (int r = 0; r < NUM_RD; r++) begin
        if (rd_rsp_valid[r] && rd_rsp_ready[r]) begin
          spb_msg_word_t expected;
          int idx;
          if (rd_exp_q[r].size() == 0) begin
            $display("FAIL msg_mem: response without a request on reader %0d", r);
            errors++;
          end else begin
            expected = rd_exp_q[r].pop_front();
            idx = rd_index_q[r].pop_front();
            pend_rd[idx]--;
            if (rd_rsp_data[r] !== expected) begin
              $display("FAIL msg_mem: reader %0d address %0d data mismatch", r, addr_set[idx]);
              errors++;
            end
            reads_done++;
          end
        end
        rd_rsp_ready[r] <= ($urandom_range(99) < 80);
      end

      // Accepted requests
      for (int r = 0; r < NUM_RD; r++) begin
        if (rd_req_valid[r] && rd_req_ready[r]) begin
          rd_exp_q[r].push_back(ref_mem[rd_index[r]]);
          rd_index_q[r].push_back(rd_index[r]);
          rd_index[r] = -1;
          rd_req_valid[r] <= 1'b0;
        end
      end
      for (int w = 0; w < NUM_WR; w++) begin
        if (wr_req_valid[w] && wr_req_ready[w]) begin
          wr_index_q[w].push_back(wr_index[w]);
          wr_data_q[w].push_back(wr_req_data[w]);
          wr_user_q[w].push_back(int'(wr_req_user[w]));
          wr_index[w] = -1;
          wr_req_valid[w] <= 1'b0;
        end
      end

      // New requests
      if (phase_fill != 0) begin
        for (int w = 0; w < NUM_WR; w++) begin
          automatic int idx = pick_fill(w < SLOT_WR);
          if (wr_index[w] < 0 && idx >= 0) begin
            wr_index[w] = idx;
            fill_taken[idx] = 1;
            pend_wr[idx]++;
            fill_count++;
            wr_req_addr[w] <= addr_set[wr_index[w]];
            wr_req_data[w] <= random_word();
            wr_req_user[w] <= WR_USER_W'(wr_count[w]);
            wr_count[w]++;
            wr_req_valid[w] <= 1'b1;
          end
        end
        if (fill_count == ADDRS && writes_done == ADDRS) phase_fill = 0;
      end else if (cycle < CYCLES) begin
        for (int r = 0; r < NUM_RD; r++) begin
          if (rd_index[r] < 0 && $urandom_range(99) < load_pct) begin
            automatic int idx = pick_read();
            if (idx >= 0) begin
              rd_index[r] = idx;
              pend_rd[idx]++;
              rd_req_addr[r] <= addr_set[idx];
              rd_req_valid[r] <= 1'b1;
            end
          end
        end
        for (int w = 0; w < NUM_WR; w++) begin
          if (wr_index[w] < 0 && $urandom_range(99) < load_pct / 2) begin
            automatic int idx = pick_write(w < SLOT_WR);
            if (idx >= 0) begin
              wr_index[w] = idx;
              pend_wr[idx]++;
              wr_req_addr[w] <= addr_set[idx];
              wr_req_data[w] <= random_word();
              wr_req_user[w] <= WR_USER_W'(wr_count[w]);
              wr_count[w]++;
              wr_req_valid[w] <= 1'b1;
            end
          end
        end
        if (cycle % 5000 == 0) load_pct = $urandom_range(20, 100);
      end else begin
        automatic bit idle = 1;
        for (int r = 0; r < NUM_RD; r++) begin
          if (rd_index[r] >= 0 || rd_exp_q[r].size() != 0) idle = 0;
        end
        for (int w = 0; w < NUM_WR; w++) begin
          if (wr_index[w] >= 0 || wr_index_q[w].size() != 0) idle = 0;
        end
        if (idle) begin
          if (errors == 0 && reads_done > 10000) begin
            $display("PASS msg_mem: %0d reads, %0d writes in %0d cycles", reads_done, writes_done, cycle);
          end else begin
            $display("FAIL msg_mem: %0d errors, %0d reads", errors, reads_done);
          end
          $finish;
        end
      end

      if (errors > 10 || cycle > WATCHDOG) begin
        $display("FAIL msg_mem: %0d errors at cycle %0d (watchdog %0d)", errors, cycle, WATCHDOG);
        $fatal(1);
      end
    end
  end

endmodule

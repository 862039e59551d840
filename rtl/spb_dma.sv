// =============================================================================
// spb_dma.sv : AXI4 manager with read and write channels
// =============================================================================

// Every read and write uses ID 0, so data and responses return in request
// order and small order queues route them to their channels. Read data and
// write responses are always accepted, so an error never stalls the bus.
// Write beats of every channel wait in one RAM with a region per channel.
module spb_dma
  import spb_pkg::*;
#(
  parameter int NR             = 3,
  parameter int NW             = 3,
  parameter int LEN_W          = 16,
  parameter int RD_DEPTH  [NR] = '{128, 64, 4},
  parameter int WR_DEPTH  [NW] = '{16, 16, 2},
  parameter int MAX_READS      = 8,
  parameter int MAX_WRITES     = 8
) (
  input logic clk,
  input logic rst_n,
  input logic rst_async_n,

  // Read channels
  input  logic [NR-1:0]              rd_cmd_valid,
  output logic [NR-1:0]              rd_cmd_ready,
  input  logic [NR-1:0][ AXI_AW-1:0] rd_cmd_addr,
  input  logic [NR-1:0][  LEN_W-1:0] rd_cmd_len,
  output logic [NR-1:0]              rd_valid,
  input  logic [NR-1:0]              rd_ready,
  output logic [NR-1:0][AXIS_DW-1:0] rd_data,
  output logic [NR-1:0]              rd_last,
  output logic [NR-1:0]              rd_err,

  // Write channels
  input  logic [NW-1:0]              wr_cmd_valid,
  output logic [NW-1:0]              wr_cmd_ready,
  input  logic [NW-1:0][ AXI_AW-1:0] wr_cmd_addr,
  input  logic [NW-1:0][  LEN_W-1:0] wr_cmd_len,
  input  logic [NW-1:0]              wr_valid,
  output logic [NW-1:0]              wr_ready,
  input  logic [NW-1:0][AXIS_DW-1:0] wr_data,
  output logic [NW-1:0]              wr_done,
  output logic [NW-1:0]              wr_err,

  // AXI4 write address
  output logic [AXI_IDW-1:0] axi_awid,
  output logic [ AXI_AW-1:0] axi_awaddr,
  output logic [        7:0] axi_awlen,
  output logic [        2:0] axi_awsize,
  output logic [        1:0] axi_awburst,
  output logic [        3:0] axi_awcache,
  output logic [        2:0] axi_awprot,
  output logic               axi_awvalid,
  input  logic               axi_awready,

  // Write data
  output logic [  AXI_DW-1:0] axi_wdata,
  output logic [AXI_DW/8-1:0] axi_wstrb,
  output logic                axi_wlast,
  output logic                axi_wvalid,
  input  logic                axi_wready,

  // Write response
  input  logic [AXI_IDW-1:0] axi_bid,
  input  logic [        1:0] axi_bresp,
  input  logic               axi_bvalid,
  output logic               axi_bready,

  // Read address
  output logic [AXI_IDW-1:0] axi_arid,
  output logic [ AXI_AW-1:0] axi_araddr,
  output logic [        7:0] axi_arlen,
  output logic [        2:0] axi_arsize,
  output logic [        1:0] axi_arburst,
  output logic [        3:0] axi_arcache,
  output logic [        2:0] axi_arprot,
  output logic               axi_arvalid,
  input  logic               axi_arready,

  // Read data
  input  logic [AXI_IDW-1:0] axi_rid,
  input  logic [ AXI_DW-1:0] axi_rdata,
  input  logic [        1:0] axi_rresp,
  input  logic               axi_rlast,
  input  logic               axi_rvalid,
  output logic               axi_rready,

  // No command under way and nothing outstanding on AXI
  output logic idle
);

  localparam int RCW = NR > 1 ? $clog2(NR) : 1;
  localparam int WCW = NW > 1 ? $clog2(NW) : 1;
  localparam int ROW = $clog2(MAX_READS);
  localparam int WOW = $clog2(MAX_WRITES);

  localparam logic [2:0] AXSIZE_16 = 3'd4;
  localparam logic [1:0] BURST_INC = 2'b01;
  localparam logic [3:0] CACHE_BUF = 4'b0011;

  typedef logic [RCW-1:0] rch_t;
  typedef logic [WCW-1:0] wch_t;
  typedef logic [ROW-1:0] ro_ptr_t;
  typedef logic [ROW:0] ro_cnt_t;
  typedef logic [WOW-1:0] wo_ptr_t;
  typedef logic [WOW:0] wo_cnt_t;

  localparam ro_cnt_t READS_FULL = ro_cnt_t'(MAX_READS);
  localparam wo_cnt_t WRITES_FULL = wo_cnt_t'(MAX_WRITES);

  // Write RAM regions, one per channel, in channel order
  function automatic int wr_base(input int c);
    int base = 0;
    for (int k = 0; k < c; k++) begin
      base += WR_DEPTH[k];
    end
    return base;
  endfunction

  localparam int WBUF_DEPTH = wr_base(NW);
  localparam int WBUF_AW = $clog2(WBUF_DEPTH);
  localparam int WBUF_W = WBUF_AW;

  typedef logic [WBUF_AW-1:0] wbuf_addr_t;
  typedef logic [WBUF_W-1:0] wbuf_ptr_t;

  assign axi_arid    = '0;
  assign axi_arsize  = AXSIZE_16;
  assign axi_arburst = BURST_INC;
  assign axi_arcache = CACHE_BUF;
  assign axi_arprot  = '0;
  assign axi_awid    = '0;
  assign axi_awsize  = AXSIZE_16;
  assign axi_awburst = BURST_INC;
  assign axi_awcache = CACHE_BUF;
  assign axi_awprot  = '0;
  assign axi_wstrb   = '1;

  // ---------------------------------------------------------------------------
  // Response ready
  // ---------------------------------------------------------------------------
  // RREADY and BREADY come from a copy of the block's reset synchronizer, so
  // they rise on the edge that ends the reset, like rst_n, and no reset net
  // drives a port. A flop cleared by rst_n would rise one cycle later.
  logic resp_ready_q;

  spb_rst_sync u_ready_sync (
    .clk       (clk),
    .rst_n     (rst_async_n),
    .rst_sync_n(resp_ready_q)
  );

  assign axi_rready = resp_ready_q;
  assign axi_bready = resp_ready_q;

  // ---------------------------------------------------------------------------
  // Read channels
  // ---------------------------------------------------------------------------
  logic [NR-1:0]             rreq_valid;
  logic [NR-1:0]             rreq_ready;
  logic [NR-1:0][AXI_AW-1:0] rreq_addr;
  logic [NR-1:0][7:0]        rreq_len;
  logic [NR-1:0]             rbeat_valid;
  logic                      r_err;
  logic                      r_valid_q;
  logic [AXI_IDW-1:0]        r_id_q;
  logic [AXI_DW-1:0]         r_data_q;
  logic [1:0]                r_resp_q;
  logic                      r_last_q;

  // Read beats are registered at the port before they reach the beat RAMs,
  // because the port's minimum input delay leaves no hold margin at a macro
  // behind the clock tree.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rvalid && axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rvalid && axi_rready) begin
      r_id_q   <= axi_rid;
      r_data_q <= axi_rdata;
      r_resp_q <= axi_rresp;
      r_last_q <= axi_rlast;
    end
  end

  // Any response other than OKAY, or one with another ID, counts as an error.
  assign r_err = r_resp_q != 2'b00 || r_id_q != '0;

  for (genvar c = 0; c < NR; c++) begin : g_rd
    spb_dma_rd_chan #(
      .DEPTH(RD_DEPTH[c]),
      .LEN_W(LEN_W)
    ) u_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (rd_cmd_valid[c]),
      .cmd_ready (rd_cmd_ready[c]),
      .cmd_addr  (rd_cmd_addr[c]),
      .cmd_len   (rd_cmd_len[c]),
      .req_valid (rreq_valid[c]),
      .req_ready (rreq_ready[c]),
      .req_addr  (rreq_addr[c]),
      .req_len   (rreq_len[c]),
      .beat_valid(rbeat_valid[c]),
      .beat_data (r_data_q),
      .beat_err  (r_err),
      .out_valid (rd_valid[c]),
      .out_ready (rd_ready[c]),
      .out_data  (rd_data[c]),
      .out_last  (rd_last[c]),
      .out_err   (rd_err[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Read address, round robin
  // ---------------------------------------------------------------------------
  rch_t                   ar_rr_q;
  rch_t                   ar_pick;
  logic                   ar_any;
  logic                   ar_load;
  logic [ROW:0]           rorder_count_q;
  logic [ROW-1:0]         rorder_wr_q;
  logic [ROW-1:0]         rorder_rd_q;
  rch_t [MAX_READS-1:0]   rorder_q;
  logic                   r_fire;
  logic                   r_end;

  // First requester at or above the pointer, else the first below it
  always_comb begin
    logic above;
    rch_t above_pick;
    above      = 1'b0;
    above_pick = '0;
    ar_any     = 1'b0;
    ar_pick    = ar_rr_q;
    for (int c = NR - 1; c >= 0; c--) begin
      if (rreq_valid[c]) begin
        ar_any  = 1'b1;
        ar_pick = rch_t'(unsigned'(c));
        if (rch_t'(unsigned'(c)) >= ar_rr_q) begin
          above      = 1'b1;
          above_pick = rch_t'(unsigned'(c));
        end
      end
    end
    if (above) begin
      ar_pick = above_pick;
    end
  end

  assign ar_load = ar_any && (!axi_arvalid || axi_arready) && rorder_count_q != READS_FULL;

  always_comb begin
    rreq_ready = '0;
    rreq_ready[ar_pick] = ar_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid <= 1'b0;
      ar_rr_q     <= '0;
    end else if (ar_load) begin
      axi_arvalid <= 1'b1;
      ar_rr_q     <= ar_pick == rch_t'(NR - 1) ? '0 : ar_pick + rch_t'(1);
    end else if (axi_arready) begin
      axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      axi_araddr <= rreq_addr[ar_pick];
      axi_arlen  <= rreq_len[ar_pick];
    end
  end

  // ---------------------------------------------------------------------------
  // Read data routing
  // ---------------------------------------------------------------------------
  assign r_fire = r_valid_q && rorder_count_q != '0;
  assign r_end  = r_fire && r_last_q;

  always_comb begin
    rbeat_valid = '0;
    rbeat_valid[rorder_q[rorder_rd_q]] = r_fire;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rorder_count_q <= '0;
      rorder_wr_q    <= '0;
      rorder_rd_q    <= '0;
    end else begin
      if (ar_load) begin
        rorder_wr_q <= rorder_wr_q + ro_ptr_t'(1);
      end
      if (r_end) begin
        rorder_rd_q <= rorder_rd_q + ro_ptr_t'(1);
      end
      rorder_count_q <= rorder_count_q + ro_cnt_t'(ar_load) - ro_cnt_t'(r_end);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      rorder_q[rorder_wr_q] <= ar_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  logic [NW-1:0]             wreq_valid;
  logic [NW-1:0]             wreq_ready;
  logic [NW-1:0][AXI_AW-1:0] wreq_addr;
  logic [NW-1:0][7:0]        wreq_len;
  logic [NW-1:0]             wreq_last;
  logic [NW-1:0]             push_valid;
  logic [NW-1:0]             push_ready;
  wbuf_ptr_t [NW-1:0]        push_addr;
  logic [NW-1:0][AXI_DW-1:0] push_data;
  logic [NW-1:0]             fetch;
  wbuf_ptr_t [NW-1:0]        fetch_addr;
  logic [NW-1:0]             rsp_valid;
  logic                      border_last;
  logic                      b_err;

  for (genvar c = 0; c < NW; c++) begin : g_wr
    spb_dma_wr_chan #(
      .DEPTH(WR_DEPTH[c]),
      .LEN_W(LEN_W),
      .BUF_W(WBUF_W)
    ) u_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (wr_cmd_valid[c]),
      .cmd_ready (wr_cmd_ready[c]),
      .cmd_addr  (wr_cmd_addr[c]),
      .cmd_len   (wr_cmd_len[c]),
      .in_valid  (wr_valid[c]),
      .in_ready  (wr_ready[c]),
      .in_data   (wr_data[c]),
      .req_valid (wreq_valid[c]),
      .req_ready (wreq_ready[c]),
      .req_addr  (wreq_addr[c]),
      .req_len   (wreq_len[c]),
      .req_last  (wreq_last[c]),
      .push_valid(push_valid[c]),
      .push_ready(push_ready[c]),
      .push_addr (push_addr[c]),
      .push_data (push_data[c]),
      .fetch     (fetch[c]),
      .fetch_addr(fetch_addr[c]),
      .rsp_valid (rsp_valid[c]),
      .rsp_err   (b_err),
      .rsp_last  (border_last),
      .done      (wr_done[c]),
      .done_err  (wr_err[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Write address, round robin
  // ---------------------------------------------------------------------------
  // W and B order entries are made at the AW handshake.
  wch_t                  aw_rr_q;
  wch_t                  aw_pick;
  logic                  aw_any;
  logic                  aw_load;
  wch_t                  aw_chan_q;
  logic                  aw_last_q;
  logic                  aw_fire;
  logic [WOW:0]          border_count_q;
  logic [WOW-1:0]        border_wr_q;
  logic [WOW-1:0]        border_rd_q;
  wch_t [MAX_WRITES-1:0] border_chan_q;
  logic [MAX_WRITES-1:0] border_last_q;
  logic [WOW:0]          worder_count_q;
  logic [WOW-1:0]        worder_wr_q;
  wch_t [MAX_WRITES-1:0] worder_chan_q;
  logic [MAX_WRITES-1:0][7:0] worder_len_q;

  always_comb begin
    logic above;
    wch_t above_pick;
    above      = 1'b0;
    above_pick = '0;
    aw_any     = 1'b0;
    aw_pick    = aw_rr_q;
    for (int c = NW - 1; c >= 0; c--) begin
      if (wreq_valid[c]) begin
        aw_any  = 1'b1;
        aw_pick = wch_t'(unsigned'(c));
        if (wch_t'(unsigned'(c)) >= aw_rr_q) begin
          above      = 1'b1;
          above_pick = wch_t'(unsigned'(c));
        end
      end
    end
    if (above) begin
      aw_pick = above_pick;
    end
  end

  assign aw_fire = axi_awvalid && axi_awready;
  assign aw_load = aw_any && (!axi_awvalid || axi_awready)
                && border_count_q + wo_cnt_t'(axi_awvalid) < WRITES_FULL;

  always_comb begin
    wreq_ready = '0;
    wreq_ready[aw_pick] = aw_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awvalid <= 1'b0;
      aw_rr_q     <= '0;
    end else if (aw_load) begin
      axi_awvalid <= 1'b1;
      aw_rr_q     <= aw_pick == wch_t'(NW - 1) ? '0 : aw_pick + wch_t'(1);
    end else if (axi_awready) begin
      axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      axi_awaddr <= wreq_addr[aw_pick];
      axi_awlen  <= wreq_len[aw_pick];
      aw_chan_q  <= aw_pick;
      aw_last_q  <= wreq_last[aw_pick];
    end
  end

  // ---------------------------------------------------------------------------
  // Write RAM
  // ---------------------------------------------------------------------------
  // One staged beat per channel competes for the write port, round robin. The
  // read port serves the write data channel only. A beat is read after the
  // cycle of its write and a channel never writes over its unread beats, so
  // no read meets a write of its own address.
  wch_t       push_rr_q;
  wch_t       push_pick;
  logic       push_any;
  wbuf_addr_t push_ram_addr;
  wch_t       fetch_chan;
  wbuf_addr_t fetch_ram_addr;
  logic       fetch_req;
  logic [AXI_DW-1:0] wbuf_rd_data;

  always_comb begin
    logic above;
    wch_t above_pick;
    above      = 1'b0;
    above_pick = '0;
    push_any   = 1'b0;
    push_pick  = push_rr_q;
    for (int c = NW - 1; c >= 0; c--) begin
      if (push_valid[c]) begin
        push_any  = 1'b1;
        push_pick = wch_t'(unsigned'(c));
        if (wch_t'(unsigned'(c)) >= push_rr_q) begin
          above      = 1'b1;
          above_pick = wch_t'(unsigned'(c));
        end
      end
    end
    if (above) begin
      push_pick = above_pick;
    end
  end

  always_comb begin
    push_ready = '0;
    push_ready[push_pick] = push_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_rr_q <= '0;
    end else if (push_any) begin
      push_rr_q <= push_pick == wch_t'(NW - 1) ? '0 : push_pick + wch_t'(1);
    end
  end

  wbuf_addr_t [NW-1:0] region_base;

  for (genvar c = 0; c < NW; c++) begin : g_region
    assign region_base[c] = wbuf_addr_t'(unsigned'(wr_base(c)));
  end

  assign push_ram_addr  = region_base[push_pick] + wbuf_addr_t'(push_addr[push_pick]);
  assign fetch_ram_addr = region_base[fetch_chan] + wbuf_addr_t'(fetch_addr[fetch_chan]);

  spb_ram_1r1w #(
    .DEPTH(WBUF_DEPTH),
    .WIDTH(AXI_DW)
  ) u_wbuf (
    .clk    (clk),
    .rd_req (fetch_req),
    .rd_addr(fetch_ram_addr),
    .rd_data(wbuf_rd_data),
    .wr_req (push_any),
    .wr_addr(push_ram_addr),
    .wr_data(push_data[push_pick])
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Beats are read ahead of the W handshake, burst by burst in AW order, into
  // a two-entry stage of flops that drives the W channel.
  typedef struct packed {
    logic              last;
    logic [AXI_DW-1:0] data;
  } wbeat_t;

  typedef logic [1:0] stage_cnt_t;

  logic [7:0]  fetch_count_q;
  wo_ptr_t     fetch_rd_q;
  wo_cnt_t     fetch_left_q;
  logic        fetch_last;
  logic        fetch_pending_q;
  logic        fetch_last_q;
  wbeat_t      wstage_q [2];
  stage_cnt_t  wstage_count_q;
  logic        w_fire;
  logic        w_end;

  assign fetch_chan = worder_chan_q[fetch_rd_q];
  assign fetch_last = fetch_count_q == worder_len_q[fetch_rd_q];
  assign fetch_req  = fetch_left_q != '0
                   && wstage_count_q + stage_cnt_t'(fetch_pending_q) < stage_cnt_t'(2);

  always_comb begin
    fetch = '0;
    fetch[fetch_chan] = fetch_req;
  end

  assign axi_wvalid = wstage_count_q != '0;
  assign axi_wdata  = wstage_q[0].data;
  assign axi_wlast  = wstage_q[0].last;
  assign w_fire     = axi_wvalid && axi_wready;
  assign w_end      = w_fire && axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_count_q   <= '0;
      fetch_rd_q      <= '0;
      fetch_left_q    <= '0;
      fetch_pending_q <= 1'b0;
      wstage_count_q  <= '0;
      worder_count_q  <= '0;
      worder_wr_q     <= '0;
    end else begin
      if (fetch_req && fetch_last) begin
        fetch_count_q <= '0;
        fetch_rd_q    <= fetch_rd_q + wo_ptr_t'(1);
      end else if (fetch_req) begin
        fetch_count_q <= fetch_count_q + 8'd1;
      end
      fetch_left_q    <= fetch_left_q + wo_cnt_t'(aw_fire) - wo_cnt_t'(fetch_req && fetch_last);
      fetch_pending_q <= fetch_req;
      wstage_count_q  <= wstage_count_q + stage_cnt_t'(fetch_pending_q) - stage_cnt_t'(w_fire);
      if (aw_fire) begin
        worder_wr_q <= worder_wr_q + wo_ptr_t'(1);
      end
      worder_count_q <= worder_count_q + wo_cnt_t'(aw_fire) - wo_cnt_t'(w_end);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_req) begin
      fetch_last_q <= fetch_last;
    end
    if (w_fire) begin
      wstage_q[0] <= (wstage_count_q == stage_cnt_t'(2)) ? wstage_q[1] : wbeat_t'({fetch_last_q, wbuf_rd_data});
    end else if (fetch_pending_q && wstage_count_q == '0) begin
      wstage_q[0] <= wbeat_t'({fetch_last_q, wbuf_rd_data});
    end
    if (fetch_pending_q && !w_fire && wstage_count_q == stage_cnt_t'(1)) begin
      wstage_q[1] <= wbeat_t'({fetch_last_q, wbuf_rd_data});
    end
    if (aw_fire) begin
      worder_chan_q[worder_wr_q] <= aw_chan_q;
      worder_len_q[worder_wr_q]  <= axi_awlen;
    end
  end

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  logic b_fire;

  assign b_fire      = axi_bvalid && axi_bready && border_count_q != '0;
  assign b_err       = axi_bresp != 2'b00 || axi_bid != '0;
  assign border_last = border_last_q[border_rd_q];

  always_comb begin
    rsp_valid = '0;
    rsp_valid[border_chan_q[border_rd_q]] = b_fire;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      border_count_q <= '0;
      border_wr_q    <= '0;
      border_rd_q    <= '0;
    end else begin
      if (aw_fire) begin
        border_wr_q <= border_wr_q + wo_ptr_t'(1);
      end
      if (b_fire) begin
        border_rd_q <= border_rd_q + wo_ptr_t'(1);
      end
      border_count_q <= border_count_q + wo_cnt_t'(aw_fire) - wo_cnt_t'(b_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      border_chan_q[border_wr_q] <= aw_chan_q;
      border_last_q[border_wr_q] <= aw_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // A command offered or taken by a channel holds a transfer that is not yet
  // on AXI, and the order counts hold every transfer on AXI whose data or
  // response is owed. A command is counted from the cycle it is offered,
  // because a channel takes it in that cycle and only shows it one cycle on.
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= rd_cmd_valid == '0 && wr_cmd_valid == '0 && &rd_cmd_ready && &wr_cmd_ready
             && rorder_count_q == '0 && border_count_q == '0 && worder_count_q == '0
             && !axi_arvalid && !axi_awvalid;
    end
  end

  assign idle = idle_q;

endmodule

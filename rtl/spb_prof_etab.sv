// =============================================================================
// spb_prof_etab.sv : profile edge-table RAMs and read ports
// =============================================================================

module spb_prof_etab
  import spb_pkg::*;
#(
  parameter int COPIES = NUM_COPIES
) (
  input logic clk,
  input logic rst_n,

  // Validation channel
  input  logic                         val_req,
  input  logic                         val_we,
  input  logic           [ COPY_W-1:0] val_copy,
  input  logic           [ETAB_AW-1:0] val_addr,
  input  spb_etab_word_t               val_wdata,
  output spb_etab_word_t               val_rdata,

  // Register channel
  input  logic                         reg_req,
  input  logic                         reg_we,
  input  logic           [ COPY_W-1:0] reg_copy,
  input  logic           [ETAB_AW-1:0] reg_addr,
  input  spb_etab_word_t               reg_wdata,
  output spb_etab_word_t               reg_rdata,

  // Copies held by the two channels, closed to the read ports
  input logic [COPIES-1:0] copy_owned,

  // Read ports
  input  logic           [NUM_ETAB_PORTS-1:0]              et_req_valid,
  output logic           [NUM_ETAB_PORTS-1:0]              et_req_ready,
  input  logic           [NUM_ETAB_PORTS-1:0][ COPY_W-1:0] et_req_copy,
  input  logic           [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0] et_req_addr,
  output logic           [NUM_ETAB_PORTS-1:0]              et_rsp_valid,
  output spb_etab_word_t [NUM_ETAB_PORTS-1:0]              et_rsp_data
);

  localparam int PORT_W = $clog2(NUM_ETAB_PORTS);
  localparam int SEL_W = $clog2(COPIES);

  // A copy is selected by the low bits of its number. A request that names a
  // copy past COPIES is never granted.
  if ((COPIES & (COPIES - 1)) != 0 || COPIES < 2 || COPIES > NUM_COPIES) begin : g_size_check
    $error("spb_prof_etab: COPIES must be a power of two from 2 to NUM_COPIES");
  end

  // ---------------------------------------------------------------------------
  // Out of reset
  // ---------------------------------------------------------------------------
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port arbitration
  // ---------------------------------------------------------------------------
  // The copy field of a port is forced to zero while the port makes no
  // request. The readies then stay known in the netlist while idle fields
  // are unknown, which a valid term alone does not ensure, because synthesis
  // drops it where the grant already implies the request.
  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0] req_copy;

  always_comb begin
    for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
      req_copy[p] = et_req_valid[p] ? et_req_copy[p] : '0;
    end
  end

  // Ports that name the same copy in one cycle are served round robin, from
  // the port after the one served last on that copy.
  logic [COPIES-1:0][PORT_W-1:0]           last_port_q;
  logic [COPIES-1:0]                       copy_grant;
  logic [COPIES-1:0][PORT_W-1:0]           copy_port;
  logic [COPIES-1:0][NUM_ETAB_PORTS-1:0]   copy_wants;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
        copy_wants[c][p] = et_req_valid[p] && req_copy[p] == COPY_W'(unsigned'(c));
      end

      copy_grant[c] = 1'b0;
      copy_port[c]  = '0;
      for (int step = NUM_ETAB_PORTS; step >= 1; step--) begin
        int port;
        port = int'(last_port_q[c]) + step;
        if (port >= NUM_ETAB_PORTS) begin
          port = port - NUM_ETAB_PORTS;
        end
        if (copy_wants[c][port]) begin
          copy_grant[c] = live_q && !copy_owned[c];
          copy_port[c]  = PORT_W'(unsigned'(port));
        end
      end
    end

    for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
      et_req_ready[p] = copy_grant[req_copy[p][SEL_W-1:0]] && copy_port[req_copy[p][SEL_W-1:0]] == PORT_W'(unsigned'(p));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port_q <= '0;
    end else begin
      for (int c = 0; c < COPIES; c++) begin
        if (copy_grant[c]) begin
          last_port_q[c] <= copy_port[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------
  logic [COPIES-1:0]                ram_req;
  logic [COPIES-1:0]                ram_we;
  logic [COPIES-1:0][ETAB_AW-1:0]   ram_addr;
  spb_etab_word_t [COPIES-1:0]      ram_wdata;
  spb_etab_word_t [COPIES-1:0]      ram_rdata;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      ram_req[c]   = 1'b0;
      ram_we[c]    = 1'b0;
      ram_addr[c]  = et_req_addr[copy_port[c]];
      ram_wdata[c] = val_wdata;
      if (val_req && val_copy == COPY_W'(unsigned'(c))) begin
        ram_req[c]  = 1'b1;
        ram_we[c]   = val_we;
        ram_addr[c] = val_addr;
      end else if (reg_req && reg_copy == COPY_W'(unsigned'(c))) begin
        ram_req[c]   = 1'b1;
        ram_we[c]    = reg_we;
        ram_addr[c]  = reg_addr;
        ram_wdata[c] = reg_wdata;
      end else if (copy_grant[c]) begin
        ram_req[c] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    spb_ram #(
      .DEPTH(ETAB_DEPTH),
      .WIDTH(ETAB_WORD_W)
    ) u_ram (
      .clk  (clk),
      .req  (ram_req[c]),
      .we   (ram_we[c]),
      .addr (ram_addr[c]),
      .wdata(ram_wdata[c]),
      .rdata(ram_rdata[c])
    );
  end

  assign val_rdata = ram_rdata[val_copy[SEL_W-1:0]];
  assign reg_rdata = ram_rdata[reg_copy[SEL_W-1:0]];

  // ---------------------------------------------------------------------------
  // Read responses
  // ---------------------------------------------------------------------------
  // The RAM answers one cycle after the handshake and the word is registered,
  // so every response comes exactly two cycles after its request.
  logic [NUM_ETAB_PORTS-1:0]                rsp_pending_q;
  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0]    rsp_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending_q <= '0;
      et_rsp_valid  <= '0;
    end else begin
      rsp_pending_q <= et_req_valid & et_req_ready;
      et_rsp_valid  <= rsp_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
      if (et_req_valid[p] && et_req_ready[p]) begin
        rsp_copy_q[p] <= req_copy[p];
      end
      if (rsp_pending_q[p]) begin
        et_rsp_data[p] <= ram_rdata[rsp_copy_q[p][SEL_W-1:0]];
      end
    end
  end

endmodule

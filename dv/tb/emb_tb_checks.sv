module emb_tb_checks #(
    parameter int NUM_PORTS = 4,
    parameter int DATA_W    = 512
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [NUM_PORTS*8-1:0]        awid,
    input logic [NUM_PORTS*48-1:0]       awaddr,
    input logic [NUM_PORTS*8-1:0]        awlen,
    input logic [NUM_PORTS*3-1:0]        awsize,
    input logic [NUM_PORTS*2-1:0]        awburst,
    input logic [NUM_PORTS-1:0]          awlock,
    input logic [NUM_PORTS*4-1:0]        awcache,
    input logic [NUM_PORTS*3-1:0]        awprot,
    input logic [NUM_PORTS*4-1:0]        awqos,
    input logic [NUM_PORTS-1:0]          awvalid,
    input logic [NUM_PORTS-1:0]          awready,
    input logic [NUM_PORTS*DATA_W-1:0]   wdata,
    input logic [NUM_PORTS*DATA_W/8-1:0] wstrb,
    input logic [NUM_PORTS-1:0]          wlast,
    input logic [NUM_PORTS-1:0]          wvalid,
    input logic [NUM_PORTS-1:0]          wready,
    input logic [NUM_PORTS-1:0]          bready,
    input logic [NUM_PORTS*8-1:0]        arid,
    input logic [NUM_PORTS*48-1:0]       araddr,
    input logic [NUM_PORTS*8-1:0]        arlen,
    input logic [NUM_PORTS*3-1:0]        arsize,
    input logic [NUM_PORTS*2-1:0]        arburst,
    input logic [NUM_PORTS-1:0]          arlock,
    input logic [NUM_PORTS*4-1:0]        arcache,
    input logic [NUM_PORTS*3-1:0]        arprot,
    input logic [NUM_PORTS*4-1:0]        arqos,
    input logic [NUM_PORTS-1:0]          arvalid,
    input logic [NUM_PORTS-1:0]          arready,
    input logic [NUM_PORTS-1:0]          rready,
    input logic                          psel,
    input logic                          penable,
    input logic                          pready,
    input logic                          pslverr,
    input logic [511:0]                  tdata,
    input logic [63:0]                   tkeep,
    input logic                          tlast,
    input logic [2:0]                    tid,
    input logic [7:0]                    tuser,
    input logic                          tvalid,
    input logic                          tready,
    input logic                          irq
);
  import emb_dpi_pkg::*;

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam logic [2:0] BEAT_SIZE = (DATA_W == 512) ? 3'd6 : 3'd5;

  // RESET AND SWEEP WINDOW
  int quiet_count;
  logic quiet;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_count <= 0;
    else if (quiet_count < 1024) quiet_count <= quiet_count + 1;
  end
  // The first edges are skipped because flops start from random values until that edge applies the reset.
  int edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;
  assign quiet = !rst_n || quiet_count < 1024;

  a_quiet_ports: assert property (@(posedge clk) edges >= 2 && quiet |->
      !(|arvalid) && !(|awvalid) && !(|wvalid) && !(|rready) && !(|bready) && !tvalid && !pready && !irq)
    else emb_fail($sformatf("port active in reset or sweep: arvalid %b awvalid %b wvalid %b rready %b bready %b tvalid %b pready %b irq %b",
                            arvalid, awvalid, wvalid, rready, bready, tvalid, pready, irq));

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({arvalid, awvalid, wvalid, rready, bready, tvalid, pready, irq}))
    else emb_fail("a handshake output is X");

  // STREAM
  a_axis_stable: assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> tvalid && $stable({tdata, tkeep, tlast, tid, tuser}))
    else emb_fail("stream payload changed while stalled");
  a_axis_known: assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> !$isunknown({tkeep, tlast, tid, tuser}))
    else emb_fail("stream control is X");

  // APB
  a_apb_slverr: assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> !$isunknown(pslverr))
    else emb_fail("pslverr is X");

  // AXI, PER PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    wire [47:0] ar_a = araddr[p*48+:48];
    wire [7:0]  ar_l = arlen[p*8+:8];
    wire [47:0] aw_a = awaddr[p*48+:48];
    wire [7:0]  aw_l = awlen[p*8+:8];
    wire [48:0] ar_end = {1'b0, ar_a & ~48'(BEAT_BYTES - 1)} + 49'((int'(ar_l) + 1) * BEAT_BYTES) - 49'd1;
    wire [48:0] aw_end = {1'b0, aw_a & ~48'(BEAT_BYTES - 1)} + 49'((int'(aw_l) + 1) * BEAT_BYTES) - 49'd1;

    a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
        arvalid[p] && !arready[p] |=> arvalid[p] &&
        $stable({arid[p*8+:8], ar_a, ar_l, arsize[p*3+:3], arburst[p*2+:2]}))
      else emb_fail($sformatf("port %0d AR payload changed while stalled", p));
    a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
        awvalid[p] && !awready[p] |=> awvalid[p] &&
        $stable({awid[p*8+:8], aw_a, aw_l, awsize[p*3+:3], awburst[p*2+:2]}))
      else emb_fail($sformatf("port %0d AW payload changed while stalled", p));
    a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
        wvalid[p] && !wready[p] |=> wvalid[p] &&
        $stable({wdata[p*DATA_W+:DATA_W], wstrb[p*DATA_W/8+:DATA_W/8], wlast[p]}))
      else emb_fail($sformatf("port %0d W payload changed while stalled", p));

    a_ar_fields: assert property (@(posedge clk) disable iff (!rst_n)
        arvalid[p] |-> arsize[p*3+:3] == BEAT_SIZE && arburst[p*2+:2] == 2'b01 &&
        arcache[p*4+:4] == 4'b0011 && arprot[p*3+:3] == 3'b000 && !arlock[p] && arqos[p*4+:4] == 4'd0)
      else emb_fail($sformatf("port %0d AR attributes wrong", p));
    a_aw_fields: assert property (@(posedge clk) disable iff (!rst_n)
        awvalid[p] |-> awsize[p*3+:3] == BEAT_SIZE && awburst[p*2+:2] == 2'b01 &&
        awcache[p*4+:4] == 4'b0011 && awprot[p*3+:3] == 3'b000 && !awlock[p] && awqos[p*4+:4] == 4'd0)
      else emb_fail($sformatf("port %0d AW attributes wrong", p));
    a_ar_4k: assert property (@(posedge clk) disable iff (!rst_n)
        arvalid[p] |-> ar_end[48:12] == {1'b0, ar_a[47:12]})
      else emb_fail($sformatf("port %0d read burst at %h len %0d crosses 4 KB", p, ar_a, ar_l));
    a_aw_4k: assert property (@(posedge clk) disable iff (!rst_n)
        awvalid[p] |-> aw_end[48:12] == {1'b0, aw_a[47:12]})
      else emb_fail($sformatf("port %0d write burst at %h len %0d crosses 4 KB", p, aw_a, aw_l));
    a_aw_aligned: assert property (@(posedge clk) disable iff (!rst_n)
        awvalid[p] |-> (aw_a & 48'(BEAT_BYTES - 1)) == 48'd0)
      else emb_fail($sformatf("port %0d write address %h not beat aligned", p, aw_a));
    a_ar_known: assert property (@(posedge clk) disable iff (!rst_n)
        arvalid[p] |-> !$isunknown({arid[p*8+:8], ar_a, ar_l}))
      else emb_fail($sformatf("port %0d AR payload is X", p));
  end

endmodule

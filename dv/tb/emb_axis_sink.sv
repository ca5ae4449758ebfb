module emb_axis_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  int           ready_pct,
    input  logic [511:0] tdata,
    input  logic [63:0]  tkeep,
    input  logic         tlast,
    input  logic [2:0]   tid,
    input  logic [7:0]   tuser,
    input  logic         tvalid,
    output logic         tready,
    output longint       beats,
    output longint       bags
);
  import emb_dpi_pkg::*;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      beats  <= 0;
      bags   <= 0;
    end else begin
      if (tvalid && tready) begin
        emb_stream_beat(tdata, tkeep, int'(tlast), int'(tid), int'(tuser));
        beats <= beats + 1;
        if (tlast) bags <= bags + 1;
      end
      tready <= (ready_pct >= 100) || (emb_tb_rand(100) < ready_pct);
    end
  end

endmodule

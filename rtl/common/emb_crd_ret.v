// Registered control read return beat.
module emb_crd_ret #(
    parameter ID_W   = 6,
    parameter DATA_W = 512
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              crd_ret_valid,
    input  wire [  ID_W-1:0] crd_ret_id,
    input  wire [DATA_W-1:0] crd_ret_data,
    input  wire [       1:0] crd_ret_resp,
    input  wire              crd_ret_last,
    output reg               ret_valid,
    output reg  [  ID_W-1:0] ret_id,
    output reg  [DATA_W-1:0] ret_data,
    output reg  [       1:0] ret_resp,
    output reg               ret_last
);

  // BEAT CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_id    <= {ID_W{1'b0}};
      ret_resp  <= 2'b00;
      ret_last  <= 1'b0;
    end else begin
      ret_valid <= crd_ret_valid;
      if (crd_ret_valid) begin
        ret_id   <= crd_ret_id;
        ret_resp <= crd_ret_resp;
        ret_last <= crd_ret_last;
      end
    end
  end

  // BEAT DATA
  always @(posedge clk) begin
    if (crd_ret_valid) begin
      ret_data <= crd_ret_data;
    end
  end

endmodule

// Formal wrapper of emb_crd_ret: every beat is passed on once, one cycle later, unchanged.
module emb_crd_ret_formal #(
    parameter ID_W   = 2,
    parameter DATA_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              crd_ret_valid,
    input wire [  ID_W-1:0] crd_ret_id,
    input wire [DATA_W-1:0] crd_ret_data,
    input wire [       1:0] crd_ret_resp,
    input wire              crd_ret_last
);

  wire              ret_valid;
  wire [  ID_W-1:0] ret_id;
  wire [DATA_W-1:0] ret_data;
  wire [       1:0] ret_resp;
  wire              ret_last;

  emb_crd_ret #(
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_ret_valid(crd_ret_valid),
      .crd_ret_id   (crd_ret_id),
      .crd_ret_data (crd_ret_data),
      .crd_ret_resp (crd_ret_resp),
      .crd_ret_last (crd_ret_last),
      .ret_valid    (ret_valid),
      .ret_id       (ret_id),
      .ret_data     (ret_data),
      .ret_resp     (ret_resp),
      .ret_last     (ret_last)
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // LAST BEAT
  reg                          valid_q;
  reg [ID_W+DATA_W+2:0] beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= crd_ret_valid;
      if (crd_ret_valid) begin
        beat_q <= {crd_ret_id, crd_ret_data, crd_ret_resp, crd_ret_last};
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      assert (ret_valid == valid_q);
      if (ret_valid) begin
        assert ({ret_id, ret_data, ret_resp, ret_last} == beat_q);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (ret_valid && ret_last);
    end
  end

endmodule

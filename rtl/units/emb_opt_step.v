// Row-wise Adagrad step size and new state of one row per cycle.
module emb_opt_step (
    clk,
    rst_n,
    in_valid,
    in_entry,
    in_state,
    in_sumsq,
    in_inv_dim,
    in_eps,
    in_lr,
    out_valid,
    out_entry,
    out_coef,
    out_state
);

  localparam ENTRY_W = 6;
  localparam LATENCY = 27;

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [ENTRY_W-1:0] in_entry;
  input wire [31:0] in_state;
  input wire [31:0] in_sumsq;
  input wire [31:0] in_inv_dim;
  input wire [31:0] in_eps;
  input wire [31:0] in_lr;

  output wire out_valid;
  output wire [ENTRY_W-1:0] out_entry;
  output wire [31:0] out_coef;  // -lr / sqrt(state + eps)
  output wire [31:0] out_state;

  // OPERAND LINES
  reg  [LATENCY*(1+ENTRY_W)-1:0] ctl_line;
  reg  [               2*32-1:0] state_line;
  reg  [               5*32-1:0] eps_line;
  reg  [              25*32-1:0] lr_line;
  reg  [              22*32-1:0] new_line;
  wire [                   31:0] share_s2;
  wire [                   31:0] state_s5;
  wire [                   31:0] sum_s8;
  wire [                   31:0] root_s25;
  wire [                   31:0] neg_lr = {!in_lr[31], in_lr[30:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_line <= {(LATENCY * (1 + ENTRY_W)) {1'b0}};
    end else begin
      ctl_line <= {ctl_line[(LATENCY-1)*(1+ENTRY_W)-1:0], in_valid, in_entry};
    end
  end

  always @(posedge clk) begin
    state_line <= {state_line[31:0], in_state};
    eps_line   <= {eps_line[4*32-1:0], in_eps};
    lr_line    <= {lr_line[24*32-1:0], neg_lr};
    new_line   <= {new_line[21*32-1:0], state_s5};
  end

  // STATE
  emb_fp32_mul u_share (
      .clk (clk),
      .en  (1'b1),
      .a   (in_sumsq),
      .b   (in_inv_dim),
      .prod(share_s2)
  );

  emb_fp32_add u_state (
      .clk(clk),
      .en (1'b1),
      .a  (state_line[32+:32]),
      .b  (share_s2),
      .sum(state_s5)
  );

  // STEP SIZE
  emb_fp32_add u_eps (
      .clk(clk),
      .en (1'b1),
      .a  (state_s5),
      .b  (eps_line[4*32+:32]),
      .sum(sum_s8)
  );

  emb_fp32_rsqrt u_rsqrt (
      .clk(clk),
      .en (1'b1),
      .x  (sum_s8),
      .y  (root_s25)
  );

  emb_fp32_mul u_step (
      .clk (clk),
      .en  (1'b1),
      .a   (lr_line[24*32+:32]),
      .b   (root_s25),
      .prod(out_coef)
  );

  assign {out_valid, out_entry} = ctl_line[(LATENCY-1)*(1+ENTRY_W)+:1+ENTRY_W];
  assign out_state = new_line[21*32+:32];

endmodule

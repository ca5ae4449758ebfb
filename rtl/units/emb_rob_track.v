// Per-row completion counters and error state of the reorder buffer.
module emb_rob_track (
    clk,
    rst_n,
    alc_valid,
    alc_first,
    alc_row,
    alc_beats,
    wr_valid,
    wr_row,
    wr_resp,
    cnl_valid,
    cnl_row,
    cnl_beats,
    cnl_abort,
    qry_row,
    qry_done,
    qry_error,
    qry_decerr,
    qry_cut,
    qry_abort
);

  `include "emb_defs.vh"

  parameter ROW_W = 8;

  localparam ROWS = 1 << ROW_W;

  input wire clk;
  input wire rst_n;

  // EVENTS
  input wire alc_valid;
  input wire alc_first;
  input wire [ROW_W-1:0] alc_row;
  input wire [PIECE_BEATS_W-1:0] alc_beats;
  input wire wr_valid;
  input wire [ROW_W-1:0] wr_row;
  input wire [1:0] wr_resp;
  input wire cnl_valid;
  input wire [ROW_W-1:0] cnl_row;
  input wire [PIECE_BEATS_W-1:0] cnl_beats;
  input wire cnl_abort;

  // HEAD ROW QUERY
  input wire [ROW_W-1:0] qry_row;
  output wire qry_done;
  output wire qry_error;
  output wire qry_decerr;
  output wire qry_cut;
  output wire qry_abort;

  genvar row;

  wire [ROWS-1:0] done;
  wire [ROWS-1:0] error;
  wire [ROWS-1:0] decerr;
  wire [ROWS-1:0] cut;
  wire [ROWS-1:0] abort;

  wire [ROW_BEATS_W-1:0] alc_add = {{(ROW_BEATS_W - PIECE_BEATS_W) {1'b0}}, alc_beats};
  wire [ROW_BEATS_W-1:0] cnl_sub = {{(ROW_BEATS_W - PIECE_BEATS_W) {1'b0}}, cnl_beats};
  wire wr_error = wr_resp[1];

  // ROWS
  // Missing beats rise at allocation and fall as beats land or pieces are
  // cancelled. All three can reach one row in the same cycle.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      reg [ROW_BEATS_W-1:0] missing_q;
      reg done_q;
      reg error_q;
      reg decerr_q;
      reg cut_q;
      reg abort_q;
      wire alc_hit = alc_valid && (alc_row == row);
      wire wr_hit = wr_valid && (wr_row == row);
      wire cnl_hit = cnl_valid && (cnl_row == row);
      wire [ROW_BEATS_W-1:0] missing_next = missing_q
                                          + (alc_hit ? alc_add : {ROW_BEATS_W{1'b0}})
                                          - {{(ROW_BEATS_W - 1) {1'b0}}, wr_hit}
                                          - (cnl_hit ? cnl_sub : {ROW_BEATS_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          missing_q <= {ROW_BEATS_W{1'b0}};
          done_q    <= 1'b1;
          error_q   <= 1'b0;
          decerr_q  <= 1'b0;
          cut_q     <= 1'b0;
          abort_q   <= 1'b0;
        end else begin
          missing_q <= missing_next;
          done_q    <= (missing_next == {ROW_BEATS_W{1'b0}});
          if (alc_hit && alc_first) begin
            error_q  <= 1'b0;
            decerr_q <= 1'b0;
            cut_q    <= 1'b0;
            abort_q  <= 1'b0;
          end else begin
            if (wr_hit && wr_error && !error_q) begin
              error_q  <= 1'b1;
              decerr_q <= wr_resp[0];
            end
            if (cnl_hit) begin
              cut_q   <= 1'b1;
              abort_q <= abort_q || cnl_abort;
            end
          end
        end
      end

      assign done[row]   = done_q;
      assign error[row]  = error_q;
      assign decerr[row] = decerr_q;
      assign cut[row]    = cut_q;
      assign abort[row]  = abort_q;
    end
  endgenerate

  assign qry_done   = done[qry_row];
  assign qry_error  = error[qry_row];
  assign qry_decerr = decerr[qry_row];
  assign qry_cut    = cut[qry_row];
  assign qry_abort  = abort[qry_row];

endmodule

// Bound checkers for emb_rob and its beat storage.
module emb_rob_sva #(
    parameter ROW_W  = 8,
    parameter SLOT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic alc_valid,
    input logic alc_first,
    input logic alc_last,
    input logic [1:0] alc_kind,
    input logic [3:0] alc_beats,
    input logic [8:0] alc_start,
    input logic [9:0] rob_free_beats,
    input logic [ROW_W:0] rob_free_rows,
    input logic wr_valid,
    input logic [8:0] wr_addr,
    input logic rwr_valid,
    input logic cwr_valid,
    input logic cnl_valid,
    input logic rob_pop,
    input logic [ROW_W-1:0] head_row,
    input logic [8:0] head_start,
    input logic [7:0] head_beats,
    input logic [1:0] head_kind,
    input logic [3:0] head_tag,
    input logic head_opt,
    input logic head_done,
    input logic [3:0] alc_tag,
    input logic alc_opt,
    input logic [ROW_W-1:0] alc_row,
    input logic [8:0] seq_addr,
    input logic head_in_ready,
    input logic rq_inflight_q,
    input logic out_in_ready,
    input logic s1_valid_q,
    input logic s1_opt_q,
    input logic emit_read,
    input logic emit_token,
    input logic dlv_valid,
    input logic dlv_ready,
    input logic [1:0] dlv_kind,
    input logic dlv_meta,
    input logic dlv_row_first,
    input logic dlv_row_last,
    input logic dlv_cut,
    input logic [3:0] dlv_tag,
    input logic [SLOT_W-1:0] dlv_slot,
    input logic dlv_bag_first,
    input logic dlv_bag_last,
    input logic [31:0] dlv_weight,
    input logic [63:0] dlv_data_low,
    input logic odl_valid,
    input logic odl_first,
    input logic odl_last,
    input logic [1:0] odl_resp,
    input logic odl_cut,
    input logic [63:0] odl_data_low,
    input logic ev_valid,
    input logic ev_ready,
    input logic [7:0] ev_code
);

  localparam ROWS = 1 << ROW_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // FREE SPACE
  a_alloc_fits :
  assert property (alc_valid |-> {6'd0, alc_beats} <= rob_free_beats);
  a_alloc_row :
  assert property (alc_valid && alc_first |-> rob_free_rows != 0);
  a_free_beats_range :
  assert property (rob_free_beats <= 10'd512);
  a_free_rows_range :
  assert property (rob_free_rows <= (ROW_W + 1)'(ROWS));
  a_token_no_beats :
  assert property (alc_valid && alc_kind != 2'd0 |-> alc_beats == 0 && alc_first && alc_last);

  // QUEUE ROOM
  a_head_room :
  assert property (rq_inflight_q |-> head_in_ready);
  a_out_room :
  assert property (s1_valid_q && !s1_opt_q |-> out_in_ready);

  // DELIVERY HANDSHAKE
  a_dlv_stable :
  assert property (dlv_valid && !dlv_ready |=> dlv_valid && $stable(
      {dlv_kind, dlv_meta, dlv_row_first, dlv_row_last, dlv_cut, dlv_tag, dlv_slot, dlv_bag_first, dlv_bag_last, dlv_weight, dlv_data_low}
  ));
  a_dlv_cut_zero :
  assert property (dlv_valid && dlv_cut |-> dlv_kind == 2'd1);
  a_dlv_meta_row :
  assert property (dlv_valid && dlv_meta |-> dlv_kind == 2'd0 && !dlv_row_first && !dlv_row_last);
  // OPTIMIZER DELIVERY
  a_odl_cut_slverr :
  assert property (odl_valid && odl_cut |-> odl_resp == 2'd2 && odl_first && odl_last);
  a_odl_failed_one_item :
  assert property (odl_valid && odl_resp != 2'd0 |-> odl_first && odl_last && odl_data_low == '0);
  logic odl_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) odl_open_q <= 1'b0;
    else if (odl_valid) odl_open_q <= !odl_last;
  end

  a_odl_first_opens :
  assert property (odl_valid |-> odl_first == !odl_open_q);
  a_ev_stable :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable(ev_code));
  a_ev_code :
  assert property (ev_valid |-> ev_code == 8'd2 || ev_code == 8'd3);
  a_read_done_row :
  assert property (emit_read |-> head_kind == 2'd0 && head_done);

  // BEAT OWNERSHIP
  // Every allocated beat is written at most once before its row leaves, and
  // only allocated beats are written.
  logic [511:0] beat_alloc_q;
  logic [511:0] beat_written_q;
  logic [8:0] head_ptr_q;
  logic [ROW_W:0] pop_count_q;
  logic [ROW_W:0] closed_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_alloc_q   <= '0;
      beat_written_q <= '0;
      head_ptr_q     <= '0;
      pop_count_q    <= '0;
      closed_count_q <= '0;
    end else begin
      for (int k = 0; k < 16; k++) begin
        if (alc_valid && k < int'(alc_beats)) beat_alloc_q[9'(alc_start+9'(k))] <= 1'b1;
      end
      if (wr_valid) beat_written_q[wr_addr] <= 1'b1;
      if (rob_pop) begin
        for (int k = 0; k < 256; k++) begin
          if (k < int'(head_beats)) begin
            beat_alloc_q[9'(head_start+9'(k))]   <= 1'b0;
            beat_written_q[9'(head_start+9'(k))] <= 1'b0;
          end
        end
        head_ptr_q  <= head_ptr_q + 9'(head_beats);
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (alc_valid && alc_last) closed_count_q <= closed_count_q + 1'b1;
    end
  end

  a_alloc_clean :
  assert property (alc_valid && alc_beats != 0 |-> !beat_alloc_q[alc_start] && !beat_written_q[alc_start]);
  a_one_writer :
  assert property (!(rwr_valid && cwr_valid));
  a_write_allocated :
  assert property (wr_valid |-> beat_alloc_q[wr_addr]);
  a_write_once :
  assert property (wr_valid |-> !beat_written_q[wr_addr]);
  a_pop_in_order :
  assert property (rob_pop |-> head_row == pop_count_q[ROW_W-1:0] && head_start == head_ptr_q);
  a_pop_after_close :
  assert property (rob_pop |-> pop_count_q != closed_count_q);
  a_pop_complete :
  assert property (rob_pop && head_kind == 2'd0 |-> head_done);
  a_pop_one_kind :
  assert property (!(emit_token && emit_read));
  // FREE COUNTS AND ROW ORDER
  // Allocated beats form one run from the oldest row's first beat.
  logic [9:0] used_beats_q;
  logic [ROW_W:0] used_rows_q;
  logic [7:0] row_beats_m[ROWS];
  logic [1:0] row_kind_m[ROWS];
  logic [3:0] row_tag_m[ROWS];
  logic row_opt_m[ROWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_beats_q <= '0;
      used_rows_q  <= '0;
    end else begin
      used_beats_q <= used_beats_q + (alc_valid ? 10'(alc_beats) : 10'd0) - (rob_pop ? 10'(head_beats) : 10'd0);
      used_rows_q  <= used_rows_q + (ROW_W + 1)'(alc_valid && alc_first) - (ROW_W + 1)'(rob_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alc_valid && alc_first) begin
      row_beats_m[alc_row] <= 8'(alc_beats);
      row_kind_m[alc_row]  <= alc_kind;
      row_tag_m[alc_row]   <= alc_tag;
      row_opt_m[alc_row]   <= alc_opt;
    end else if (alc_valid) begin
      row_beats_m[alc_row] <= row_beats_m[alc_row] + 8'(alc_beats);
    end
  end

  a_free_beats_count :
  assert property (rob_free_beats == 10'd512 - used_beats_q);
  a_free_rows_count :
  assert property (rob_free_rows == (ROW_W + 1)'(ROWS) - used_rows_q);
  a_alloc_at_tail :
  assert property (alc_valid |-> alc_start == head_ptr_q + used_beats_q[8:0]);
  a_pop_row_fields :
  assert property (rob_pop |-> head_beats == row_beats_m[head_row] && head_kind == row_kind_m[head_row]
                   && head_tag == row_tag_m[head_row] && head_opt == row_opt_m[head_row]);
  a_read_written :
  assert property (emit_read |-> beat_written_q[seq_addr] && 9'(seq_addr - head_start) < 9'(head_beats));
  a_cancel_open_row :
  assert property (cnl_valid |-> rob_free_rows != (ROW_W + 1)'(ROWS));

endmodule

// The storage checker is kept with its unit.
/* verilator lint_off DECLFILENAME */
module emb_rob_store_sva (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic rd_en,
    input logic rd_block,
    input logic [7:0] wb_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_blocked_read :
  assert property (rd_en |-> !rd_block);
  a_block_needs_write :
  assert property (rd_block |-> wr_valid);

  // A buffered beat drains within a few cycles, so a stale beat is never
  // taken by the read bypass.
  int buffer_age[8];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 8; b++) buffer_age[b] <= 0;
    end else begin
      for (int b = 0; b < 8; b++) buffer_age[b] <= wb_valid[b] ? buffer_age[b] + 1 : 0;
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_age
    a_buffer_drains :
    assert property (buffer_age[b] < 16);
  end

endmodule
/* verilator lint_on DECLFILENAME */

bind emb_rob emb_rob_sva #(
    .ROW_W (ROW_W),
    .SLOT_W(BAG_SLOT_W)
) u_emb_rob_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alc_valid(alc_valid),
    .alc_first(alc_first),
    .alc_last(alc_last),
    .alc_kind(alc_kind),
    .alc_beats(alc_beats),
    .alc_start(alc_start),
    .rob_free_beats(rob_free_beats),
    .rob_free_rows(rob_free_rows),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .rwr_valid(rwr_valid),
    .cwr_valid(cwr_valid),
    .cnl_valid(cnl_valid),
    .rob_pop(rob_pop),
    .head_row(head_row),
    .head_start(head_start),
    .head_beats(head_beats),
    .head_kind(head_kind),
    .head_tag(head_tag),
    .head_opt(head_opt),
    .head_done(head_done),
    .alc_tag(alc_tag),
    .alc_opt(alc_opt),
    .alc_row(alc_row),
    .seq_addr(seq_addr),
    .head_in_ready(head_in_ready),
    .rq_inflight_q(rq_inflight_q),
    .out_in_ready(out_in_ready),
    .s1_valid_q(s1_valid_q),
    .s1_opt_q(s1_opt_q),
    .emit_read(emit_read),
    .emit_token(emit_token),
    .dlv_valid(dlv_valid),
    .dlv_ready(dlv_ready),
    .dlv_kind(dlv_kind),
    .dlv_meta(dlv_meta),
    .dlv_row_first(dlv_row_first),
    .dlv_row_last(dlv_row_last),
    .dlv_cut(dlv_cut),
    .dlv_tag(dlv_tag),
    .dlv_slot(dlv_slot),
    .dlv_bag_first(dlv_bag_first),
    .dlv_bag_last(dlv_bag_last),
    .dlv_weight(dlv_weight),
    .dlv_data_low(dlv_data[63:0]),
    .odl_valid(odl_valid),
    .odl_first(odl_first),
    .odl_last(odl_last),
    .odl_resp(odl_resp),
    .odl_cut(odl_cut),
    .odl_data_low(odl_data[63:0]),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .ev_code(ev_code)
);

bind emb_rob_store emb_rob_store_sva u_emb_rob_store_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .rd_en(rd_en),
    .rd_block(rd_block),
    .wb_valid(wb_valid)
);

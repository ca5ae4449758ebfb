// Formal wrapper of emb_rob with emb_rd's allocation, write and cancel rules as assumptions.
module emb_rob_formal #(
    parameter ROW_W = 2
) (
    clk,
    rst_n,
    slt_write,
    slt_slot,
    slt_fmt,
    slt_scale,
    slt_dim,
    slt_policy,
    alc_valid,
    alc_kind,
    alc_beats,
    alc_offset,
    alc_tag,
    alc_slot,
    alc_bag_first,
    alc_bag_last,
    alc_last,
    alc_opt,
    cnl_valid,
    cnl_beat,
    cnl_abort,
    wr_valid,
    wr_addr,
    wr_resp,
    dlv_ready,
    ev_ready
);

  `include "emb_defs.vh"

  localparam ROWS = 1 << ROW_W;
  localparam FREE_W = ROB_ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire slt_write;
  input wire [BAG_SLOT_W-1:0] slt_slot;
  input wire [FMT_W-1:0] slt_fmt;
  input wire slt_scale;
  input wire [DIM_W-1:0] slt_dim;
  input wire slt_policy;
  input wire alc_valid;
  input wire [KIND_W-1:0] alc_kind;
  input wire [PIECE_BEATS_W-1:0] alc_beats;
  input wire [5:0] alc_offset;
  input wire [TAG_W-1:0] alc_tag;
  input wire [BAG_SLOT_W-1:0] alc_slot;
  input wire alc_bag_first;
  input wire alc_bag_last;
  input wire alc_last;
  input wire alc_opt;
  input wire cnl_valid;
  input wire [ROB_ADDR_W-1:0] cnl_beat;  // first beat of the cancelled piece
  input wire cnl_abort;
  input wire wr_valid;
  input wire [ROB_ADDR_W-1:0] wr_addr;
  input wire [1:0] wr_resp;
  input wire dlv_ready;
  input wire ev_ready;

  wire alc_first;
  wire [ROB_ADDR_W-1:0] alc_start;
  wire [ROW_W-1:0] alc_row;
  wire [FREE_W-1:0] rob_free_beats;
  wire [ROW_W:0] rob_free_rows;
  wire [ROW_W-1:0] cnl_row;
  wire [PIECE_BEATS_W-1:0] cnl_beats;
  wire [ROW_W-1:0] wr_row;
  wire rel_valid;
  wire [TAG_W-1:0] rel_tag;
  wire rel_row;
  wire rel_opt;
  wire [ROW_BEATS_W-1:0] rel_beats;
  wire dlv_valid;
  wire odl_valid;
  wire ev_valid;

  emb_rob #(
      .ROW_W(ROW_W)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .slt_write     (slt_write),
      .slt_slot      (slt_slot),
      .slt_bag       ({BAG_W{1'b0}}),
      .slt_bag_len   ({BAG_W{1'b0}}),
      .slt_out_addr  ({OUT_ADDR_W{1'b0}}),
      .slt_fmt       (slt_fmt),
      .slt_scale     (slt_scale),
      .slt_dim       (slt_dim),
      .slt_policy    (slt_policy),
      .slt_pool      ({POOL_W{1'b0}}),
      .slt_ofmt      ({OFMT_W{1'b0}}),
      .alc_valid     (alc_valid),
      .alc_kind      (alc_kind),
      .alc_first     (alc_first),
      .alc_last      (alc_last),
      .alc_beats     (alc_beats),
      .alc_offset    (alc_offset),
      .alc_tag       (alc_tag),
      .alc_slot      (alc_slot),
      .alc_bag_first (alc_bag_first),
      .alc_bag_last  (alc_bag_last),
      .alc_weight    (32'd0),
      .alc_pos       ({POS_W{1'b0}}),
      .alc_flags     ({BFLAG_W{1'b0}}),
      .alc_opt       (alc_opt),
      .alc_entry     ({ORQ_ENTRY_W{1'b0}}),
      .alc_state     (1'b0),
      .alc_start     (alc_start),
      .alc_row       (alc_row),
      .rob_free_beats(rob_free_beats),
      .rob_free_rows (rob_free_rows),
      .cnl_valid     (cnl_valid),
      .cnl_row       (cnl_row),
      .cnl_beats     (cnl_beats),
      .cnl_abort     (cnl_abort),
      .rwr_valid     (wr_valid),
      .rwr_addr      (wr_addr),
      .rwr_row       (wr_row),
      .rwr_data      ({DATA_W{1'b0}}),
      .rwr_resp      (wr_resp),
      .cwr_valid     (1'b0),
      .cwr_addr      ({ROB_ADDR_W{1'b0}}),
      .cwr_row       ({ROW_W{1'b0}}),
      .cwr_data      ({DATA_W{1'b0}}),
      .cwr_resp      (2'b00),
      .rel_valid     (rel_valid),
      .rel_tag       (rel_tag),
      .rel_row       (rel_row),
      .rel_opt       (rel_opt),
      .rel_beats     (rel_beats),
      .dlv_valid     (dlv_valid),
      .dlv_ready     (dlv_ready),
      .dlv_data      (),
      .dlv_kind      (),
      .dlv_meta      (),
      .dlv_row_first (),
      .dlv_row_last  (),
      .dlv_offset    (),
      .dlv_cut       (),
      .dlv_flags     (),
      .dlv_tag       (),
      .dlv_slot      (),
      .dlv_bag_first (),
      .dlv_bag_last  (),
      .dlv_weight    (),
      .dlv_bag_len   (),
      .dlv_out_addr  (),
      .dlv_fmt       (),
      .dlv_scale     (),
      .dlv_dim       (),
      .dlv_pool      (),
      .dlv_ofmt      (),
      .odl_valid     (odl_valid),
      .odl_data      (),
      .odl_entry     (),
      .odl_state     (),
      .odl_first     (),
      .odl_last      (),
      .odl_offset    (),
      .odl_resp      (),
      .odl_cut       (),
      .odl_tag       (),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_code       (),
      .ev_tag        (),
      .ev_ring       (),
      .ev_bag        (),
      .ev_pos        (),
      .ev_fault      (),
      .ev_zero       ()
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

  // INTERNAL SIGNALS
  wire rob_pop = u_rob.rob_pop;
  wire emit_read = u_rob.emit_read;
  wire [ROW_W-1:0] head_row = u_rob.head_row;
  wire [ROB_ADDR_W-1:0] head_start = u_rob.head_start;
  wire [ROW_BEATS_W-1:0] head_beats = u_rob.head_beats;
  wire [KIND_W-1:0] head_kind = u_rob.head_kind;
  wire [TAG_W-1:0] head_tag = u_rob.head_tag;
  wire head_opt = u_rob.head_opt;
  wire [ROB_ADDR_W-1:0] seq_addr = u_rob.seq_addr;

  // BEAT AND ROW MODEL
  // Allocated beats form one run from the oldest row's first beat, and rows are freed in order.
  reg [ROB_ADDR_W-1:0] head_q;
  reg [FREE_W-1:0] used_q;
  reg [ROW_W:0] pop_count_q;  // rows delivered, with a wrap bit
  wire [ROW_W-1:0] pop_row_q = pop_count_q[ROW_W-1:0];
  reg [ROW_W:0] rows_q;
  reg open_q;
  reg [ROB_BEATS-1:0] written_q;
  reg [ROB_BEATS-1:0] cut_q;
  reg [ROB_BEATS-1:0] piece_first_q;
  reg [ROW_W-1:0] beat_row_q[0:ROB_BEATS-1];
  reg [PIECE_BEATS_W-1:0] piece_beats_q[0:ROB_BEATS-1];
  reg [ROB_ADDR_W-1:0] row_start_q[0:ROWS-1];
  reg [ROW_BEATS_W-1:0] row_beats_q[0:ROWS-1];
  reg [KIND_W-1:0] row_kind_q[0:ROWS-1];
  reg [TAG_W-1:0] row_tag_q[0:ROWS-1];
  reg row_opt_q[0:ROWS-1];
  reg row_closed_q[0:ROWS-1];
  integer b;

  assign alc_first = !open_q;

  wire [ROB_ADDR_W-1:0] tail = head_q + used_q[ROB_ADDR_W-1:0];
  wire [ROW_W-1:0] new_row = pop_row_q + rows_q[ROW_W-1:0];
  wire [ROB_ADDR_W-1:0] wr_offset = wr_addr - head_q;
  wire [ROB_ADDR_W-1:0] cnl_offset = cnl_beat - head_q;
  wire [ROB_ADDR_W-1:0] seq_offset = seq_addr - head_start;
  wire [ROB_ADDR_W-1:0] piece_beat[0:PIECE_BEATS-1];
  wire [ROB_ADDR_W-1:0] cnl_piece_beat[0:PIECE_BEATS-1];
  reg cnl_clean;

  genvar k;
  generate
    for (k = 0; k < PIECE_BEATS; k = k + 1) begin : g_piece
      assign piece_beat[k] = alc_start + k;
      assign cnl_piece_beat[k] = cnl_beat + k;
    end
  endgenerate

  always @(*) begin
    cnl_clean = 1'b1;
    for (b = 0; b < PIECE_BEATS; b = b + 1) begin
      if ((b < piece_beats_q[cnl_beat]) && (written_q[cnl_piece_beat[b]] || cut_q[cnl_piece_beat[b]])) begin
        cnl_clean = 1'b0;
      end
    end
  end

  assign cnl_row   = beat_row_q[cnl_beat];
  assign cnl_beats = piece_beats_q[cnl_beat];
  assign wr_row    = beat_row_q[wr_addr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= 0;
      used_q    <= 0;
      pop_count_q <= 0;
      rows_q    <= 0;
      open_q    <= 1'b0;
    end else begin
      used_q <= used_q + (alc_valid ? alc_beats : 0) - (rob_pop ? head_beats : 0);
      rows_q <= rows_q + (alc_valid && alc_first) - rob_pop;
      if (rob_pop) begin
        head_q    <= head_q + head_beats;
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (alc_valid) begin
        open_q <= !alc_last;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      written_q[wr_addr] <= 1'b1;
    end
    if (cnl_valid) begin
      for (b = 0; b < PIECE_BEATS; b = b + 1) begin
        if (b < cnl_beats) begin
          cut_q[cnl_piece_beat[b]] <= 1'b1;
        end
      end
    end
    if (alc_valid) begin
      for (b = 0; b < PIECE_BEATS; b = b + 1) begin
        if (b < alc_beats) begin
          written_q[piece_beat[b]]     <= 1'b0;
          cut_q[piece_beat[b]]         <= 1'b0;
          piece_first_q[piece_beat[b]] <= (b == 0);
          beat_row_q[piece_beat[b]]    <= alc_row;
        end
      end
      if (alc_beats != 0) begin
        piece_beats_q[alc_start] <= alc_beats;
      end
      if (alc_first) begin
        row_start_q[alc_row]  <= alc_start;
        row_beats_q[alc_row]  <= alc_beats;
        row_kind_q[alc_row]   <= alc_kind;
        row_tag_q[alc_row]    <= alc_tag;
        row_opt_q[alc_row]    <= alc_opt;
        row_closed_q[alc_row] <= alc_last;
      end else begin
        row_beats_q[alc_row]  <= row_beats_q[alc_row] + alc_beats;
        row_closed_q[alc_row] <= alc_last;
      end
    end
  end

  // ALLOCATOR RULES
  always @(*) begin
    if (rst_n && !init_q) begin
      if (alc_valid) begin
        assume ({{(FREE_W - PIECE_BEATS_W) {1'b0}}, alc_beats} <= rob_free_beats);
        assume (open_q || (rob_free_rows != 0));
        assume (alc_kind != 2'd3);
        if (alc_kind != KIND_ROW) begin
          assume (alc_beats == 0 && !open_q && alc_last && !alc_opt);
        end else begin
          assume (alc_beats != 0 && alc_beats <= PIECE_BEATS);
        end
        // The scale and bias of a quantized row lie inside the row's own beats.
        if (alc_last && u_rob.alc_quant) begin
          assume ({1'b0, u_rob.meta_beat} + u_rob.meta_two < u_rob.row_beats);
        end
        if (open_q) begin
          assume ({1'b0, row_beats_q[alc_row]} + alc_beats < (1 << ROW_BEATS_W));
          assume (alc_kind == row_kind_q[alc_row] && alc_opt == row_opt_q[alc_row] && alc_tag == row_tag_q[alc_row]);
        end
      end
      if (wr_valid) begin
        assume (wr_offset < used_q && !written_q[wr_addr] && !cut_q[wr_addr]);
      end
      if (cnl_valid) begin
        assume (cnl_offset < used_q && piece_first_q[cnl_beat] && cnl_clean);
        // A cancelled piece is never issued, so none of its beats is written.
        assume (!wr_valid || (((wr_addr - cnl_beat) & (ROB_BEATS - 1)) >= cnl_beats));
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n && !init_q) begin
      assert (rob_free_beats == ROB_BEATS - used_q);
      assert (rob_free_rows == ROWS - rows_q);
      if (alc_valid) begin
        assert (alc_start == tail && alc_row == (open_q ? new_row - 1'b1 : new_row));
      end
      if (rob_pop) begin
        assert (rows_q != 0 && head_row == pop_row_q && row_closed_q[head_row]);
        assert (head_start == head_q && head_start == row_start_q[head_row] && head_beats == row_beats_q[head_row]);
        assert (head_kind == row_kind_q[head_row] && head_tag == row_tag_q[head_row] && head_opt == row_opt_q[head_row]);
        assert (rel_beats == head_beats && rel_tag == head_tag);
      end
      if (emit_read) begin
        assert (seq_offset < head_beats && written_q[seq_addr]);
      end
    end
  end

  // INDUCTION INVARIANTS
  // These tie the row queue, the head queue, the completion counters and the
  // sequencer to the model, so that the proof closes by induction.
  localparam RQ_W = KIND_W + BFLAG_W + TAG_W + BAG_SLOT_W + 2 + 32 + POS_W + ROB_ADDR_W + ROW_BEATS_W + 6 + 1
                    + ROW_BEATS_W + 1 + 1 + ORQ_ENTRY_W + 1;
  localparam RI_W = ROW_W + RQ_W;
  localparam RQ_OPT = ORQ_ENTRY_W + 1;
  localparam RQ_QUANT = RQ_OPT + 2 + ROW_BEATS_W;

  wire [ROW_W:0] closed_count = pop_count_q + rows_q - open_q;
  wire [ROW_W:0] fetch_count = u_rob.rq_fetch_q;
  wire [2:0] head_level = u_rob.ri_level;
  wire [ROW_W:0] fetched = fetch_count - pop_count_q;
  wire [ROW_W:0] closed = closed_count - pop_count_q;
  reg [ROB_ADDR_W:0] used_sum;
  reg [ROB_BEATS-1:0] live_beat;
  reg [ROW_BEATS_W:0] missing[0:ROWS-1];
  reg [ROWS-1:0] any_cut;
  integer r;

  // Row fields as the row queue stores them
  function automatic rq_match;
    input [RQ_W-1:0] word;
    input [ROW_W-1:0] row;
    reg [KIND_W-1:0] kind;
    reg [TAG_W-1:0] tag;
    reg [ROB_ADDR_W-1:0] start;
    reg [ROW_BEATS_W-1:0] beats;
    reg quant;
    reg [ROW_BEATS_W-1:0] meta_beat;
    reg meta_two;
    reg opt;
    begin
      kind = word[RQ_W-1-:KIND_W];
      tag = word[RQ_W-1-KIND_W-BFLAG_W-:TAG_W];
      {start, beats} = word[RQ_QUANT+7+:ROB_ADDR_W+ROW_BEATS_W];
      quant = word[RQ_QUANT];
      meta_beat = word[RQ_OPT+2+:ROW_BEATS_W];
      meta_two = word[RQ_OPT+1];
      opt = word[RQ_OPT];
      rq_match = (kind == row_kind_q[row]) && (tag == row_tag_q[row]) && (start == row_start_q[row])
          && (beats == row_beats_q[row]) && (opt == row_opt_q[row])
          && (!quant || ({1'b0, meta_beat} + meta_two < beats));
    end
  endfunction

  // Beats are counted by their own row labels, so that no row range is
  // indexed through a computed address.
  always @(*) begin
    used_sum = 0;
    any_cut = 0;
    for (b = 0; b < ROB_BEATS; b = b + 1) begin
      live_beat[b] = ((b - head_q) & (ROB_BEATS - 1)) < used_q;
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      missing[r] = 0;
      if (((r - pop_row_q) & (ROWS - 1)) < rows_q) begin
        used_sum = used_sum + row_beats_q[r];
      end
      for (b = 0; b < ROB_BEATS; b = b + 1) begin
        if (live_beat[b] && (beat_row_q[b] == r)) begin
          if (!written_q[b] && !cut_q[b]) begin
            missing[r] = missing[r] + 1;
          end
          if (cut_q[b]) begin
            any_cut[r] = 1'b1;
          end
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < ROWS; g = g + 1) begin : g_inv_row
      wire live = ((g - pop_row_q) & (ROWS - 1)) < rows_q;
      wire [ROW_W:0] age = (g - pop_row_q) & (ROWS - 1);
      wire [ROW_BEATS_W-1:0] track_missing = u_rob.u_track.g_row[g].missing_q;
      wire track_done = u_rob.u_track.g_row[g].done_q;
      wire track_cut = u_rob.u_track.g_row[g].cut_q;
      wire [RQ_W-1:0] ram_word = u_rob.u_row_ram.g_array.mem[g];
      integer beat;

      always @(*) begin
        if (rst_n && !init_q) begin
          assert (track_done == (track_missing == 0));
          if (live) begin
            assert (track_missing == missing[g] && track_cut == any_cut[g]);
            if (row_kind_q[g] != KIND_ROW) begin
              assert (row_beats_q[g] == 0 && row_closed_q[g] && !row_opt_q[g]);
            end else begin
              assert (row_beats_q[g] != 0);
            end
            if ((age + 1 < rows_q) || !open_q) begin
              assert (row_closed_q[g]);
            end
            if (age + 1 < rows_q) begin
              assert (row_start_q[(g + 1) % ROWS] == row_start_q[g] + row_beats_q[g]);
            end else begin
              assert (tail == row_start_q[g] + row_beats_q[g]);
            end
            // The newest closed row may still wait in the write register.
            if ((age >= fetched) && (age + u_rob.rq_write_q < closed)) begin
              assert (rq_match(ram_word, g));
            end
            for (beat = 0; beat < ROB_BEATS; beat = beat + 1) begin
              if (((beat - row_start_q[g]) & (ROB_BEATS - 1)) < row_beats_q[g]) begin
                assert (live_beat[beat] && beat_row_q[beat] == g);
              end
            end
          end else begin
            assert (track_missing == 0);
          end
        end
      end
    end

    for (g = 0; g < 4; g = g + 1) begin : g_inv_head
      wire [1:0] position = u_rob.u_head_fifo.fifo_rd_ptr + g;
      wire [RI_W-1:0] entry = u_rob.u_head_fifo.fifo_mem[position];
      wire [ROW_W-1:0] row = pop_row_q + g;

      always @(*) begin
        if (rst_n && !init_q && (g < head_level)) begin
          assert (entry[RI_W-1-:ROW_W] == row && rq_match(entry[RQ_W-1:0], row));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && !init_q) begin
      assert (rows_q <= ROWS && used_q <= ROB_BEATS && used_sum == used_q);
      assert (u_rob.rob_closed_q == closed_count && fetched <= closed);
      assert (head_level <= 4 && fetched == head_level + u_rob.rq_inflight_q);
      if (u_rob.rq_write_q) begin
        assert (closed != 0 && u_rob.rq_write_row_q == closed_count[ROW_W-1:0] - 1'b1);
        assert (rq_match(u_rob.rq_write_data_q, closed_count[ROW_W-1:0] - 1'b1));
      end
      if (u_rob.rq_fetch_en_q) begin
        assert (fetched + u_rob.rq_write_q < closed);
      end
      assert (u_rob.u_head_fifo.fifo_wr_ptr == u_rob.u_head_fifo.fifo_rd_ptr + head_level[1:0]);
      assert (alc_start == tail);
      if (open_q) begin
        assert (rows_q != 0 && !row_closed_q[alc_row]);
        assert (u_rob.open_start_q == row_start_q[alc_row] && u_rob.open_beats_q == row_beats_q[alc_row]);
      end
      if (rows_q != 0) begin
        assert (row_start_q[pop_row_q] == head_q);
      end else begin
        assert (used_q == 0);
      end
      if (u_rob.rq_inflight_q) begin
        assert (u_rob.rq_inflight_row_q == fetch_count[ROW_W-1:0] - 1'b1);
        assert (rq_match(u_rob.u_row_ram.g_array.rd_data_q, fetch_count[ROW_W-1:0] - 1'b1));
      end
      if (u_rob.head_valid) begin
        assert (u_rob.seq_beat_q < head_beats || (u_rob.seq_beat_q == 0));
        if (!u_rob.seq_in_data) begin
          assert (u_rob.seq_beat_q == 0);
        end
        if (u_rob.seq_data_q || u_rob.seq_meta_q) begin
          assert (u_rob.head_quant && (u_rob.head_meta_two || !u_rob.seq_meta_q));
        end
      end else begin
        assert (u_rob.seq_beat_q == 0 && !u_rob.seq_data_q && !u_rob.seq_meta_q);
      end
      for (b = 0; b < ROB_BEATS; b = b + 1) begin
        if (live_beat[b]) begin
          assert (((b - row_start_q[beat_row_q[b]]) & (ROB_BEATS - 1)) < row_beats_q[beat_row_q[b]]);
          assert (((beat_row_q[b] - pop_row_q) & (ROWS - 1)) < rows_q);
          if (piece_first_q[b]) begin
            assert (((b - row_start_q[beat_row_q[b]]) & (ROB_BEATS - 1)) + piece_beats_q[b] <= row_beats_q[beat_row_q[b]]);
            assert (piece_beats_q[b] != 0 && piece_beats_q[b] <= PIECE_BEATS);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (rob_pop && head_kind == KIND_ROW && !head_opt && pop_row_q == ROWS - 1);
      cover (odl_valid);
      cover (ev_valid);
    end
  end

endmodule

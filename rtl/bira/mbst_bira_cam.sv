module mbst_bira_cam #(
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter int CAM_DEPTH = mbst_pkg::CAM_ENTRIES,
    localparam int ROW_W = MEM_ADDR_WIDTH,
    localparam int CAM_COUNT_W = $clog2(CAM_DEPTH + 1),
    localparam int FREE_ROW_W = $clog2(mbst_pkg::SPARE_ROWS + 1),
    localparam int FREE_COLUMN_W = $clog2(mbst_pkg::SPARE_COLUMNS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // macro context
    input logic i_clear,
    input logic i_load,
    input mbst_pkg::repair_t i_repair,

    // lookup of the next failing read
    input logic [ROW_W-1:0] i_lookup_row,
    input logic [MEM_DATA_WIDTH-1:0] i_lookup_bits,
    output logic [MEM_DATA_WIDTH-1:0] o_lookup_remaining,
    output logic o_lookup_covered,
    output logic o_settled,

    // failing read
    input logic i_word,
    input logic [ROW_W-1:0] i_word_row,
    input logic [MEM_DATA_WIDTH-1:0] i_word_bits,
    output logic o_done,

    // state for the allocation
    output logic [CAM_DEPTH-1:0] o_entry_valid,
    output logic [CAM_DEPTH-1:0][ROW_W-1:0] o_entry_row,
    output logic [CAM_DEPTH-1:0][mbst_pkg::BIT_W-1:0] o_entry_bit,
    output logic [FREE_ROW_W-1:0] o_free_rows,
    output logic [FREE_COLUMN_W-1:0] o_free_columns,
    output mbst_pkg::spare_row_t [mbst_pkg::SPARE_ROWS-1:0] o_must_rows,
    output logic [MEM_DATA_WIDTH-1:0] o_must_columns,
    output logic o_pending,
    output logic o_unrepairable,
    output logic o_overflow
);

  import mbst_pkg::*;

  localparam int SAT_W = FREE_COLUMN_W + 1;
  localparam int ROW_COUNT_W = CAM_COUNT_W;

  typedef enum logic [2:0] {
    CAM_IDLE,
    CAM_EVAL,
    CAM_COUNT,
    CAM_DECIDE,
    CAM_APPLY
  } cam_state_e;

  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [BIT_W-1:0] bit_index;
  } cam_entry_t;

  // masks of the bit positions whose index has bit k set
  function automatic logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] bit_index_masks();
    logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] masks;
    for (int k = 0; k < BIT_W; k++) begin
      for (int bit_index = 0; bit_index < MEM_DATA_WIDTH; bit_index++) begin
        masks[k][bit_index] = ((bit_index >> k) & 1) == 1;
      end
    end
    return masks;
  endfunction

  localparam logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] INDEX_MASKS = bit_index_masks();

  // lowest set bit: parallel prefix OR, then the one-hot position encoded
  function automatic logic [BIT_W:0] lowest_bit(input logic [MEM_DATA_WIDTH-1:0] bits);
    logic [MEM_DATA_WIDTH-1:0] prefix;
    logic [MEM_DATA_WIDTH-1:0] onehot;
    logic [BIT_W-1:0] index;
    prefix = bits;
    for (int shift = 1; shift < MEM_DATA_WIDTH; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    onehot = bits & ~(prefix << 1);
    for (int k = 0; k < BIT_W; k++) begin
      index[k] = |(onehot & INDEX_MASKS[k]);
    end
    return {|bits, index};
  endfunction

  // bit count saturated just above the spare columns
  function automatic logic [SAT_W-1:0] saturated_count(input logic [MEM_DATA_WIDTH-1:0] bits);
    logic [BIT_COUNT_W-1:0] count;
    count = BIT_COUNT_W'($countones(bits));
    return count > BIT_COUNT_W'(SPARE_COLUMNS + 1) ? SAT_W'(SPARE_COLUMNS + 1) : SAT_W'(count);
  endfunction

  cam_state_e state_r;
  cam_state_e state_nxt;
  cam_entry_t [CAM_DEPTH-1:0] cam_r;
  cam_entry_t [CAM_DEPTH-1:0] cam_nxt;
  logic [CAM_COUNT_W-1:0] count_r;
  logic [CAM_COUNT_W-1:0] count_nxt;
  logic [FREE_ROW_W-1:0] free_rows_r;
  logic [FREE_ROW_W-1:0] free_rows_nxt;
  logic [FREE_COLUMN_W-1:0] free_columns_r;
  logic [FREE_COLUMN_W-1:0] free_columns_nxt;
  logic [MEM_DATA_WIDTH-1:0] used_columns_r;
  logic [MEM_DATA_WIDTH-1:0] used_columns_nxt;
  logic [MEM_DATA_WIDTH-1:0] must_columns_r;
  logic [MEM_DATA_WIDTH-1:0] must_columns_nxt;
  spare_row_t [SPARE_ROWS-1:0] must_rows_r;
  spare_row_t [SPARE_ROWS-1:0] must_rows_nxt;
  logic unrepairable_r;
  logic unrepairable_nxt;
  logic overflow_r;
  logic overflow_nxt;
  logic done;

  // entries that a repeated read leaves alone
  logic [CAM_DEPTH-1:0] stable;
  logic [CAM_DEPTH-1:0] stable_r;
  logic quiet_r;
  logic [CAM_DEPTH-1:0] lookup_hit;
  logic [MEM_DATA_WIDTH-1:0] lookup_held;

  // word in process
  logic [ROW_W-1:0] row_r;
  logic [MEM_DATA_WIDTH-1:0] bits_r;
  logic [MEM_DATA_WIDTH-1:0] bits_nxt;
  logic drop_r;
  logic drop_nxt;
  logic [ROW_COUNT_W-1:0] row_count_r;
  logic [SAT_W-1:0] bit_count_r;
  logic [BIT_W-1:0] bit_r;
  logic [BIT_W-1:0] bit_nxt;
  logic [BIT_W:0] lowest;
  logic row_covered;
  logic [ROW_COUNT_W-1:0] row_count;
  logic [CAM_DEPTH-1:0] row_match;
  logic [CAM_DEPTH-1:0] bit_match;
  logic present;
  logic [CAM_COUNT_W:0] bit_entries;
  logic [CAM_DEPTH-1:0] keep;
  logic compact;
  logic [CAM_COUNT_W-1:0] position;

  // existing repair
  logic [FREE_ROW_W-1:0] load_rows;
  logic [FREE_COLUMN_W-1:0] load_columns;
  logic [MEM_DATA_WIDTH-1:0] load_mask;

  always_comb begin
    load_rows = FREE_ROW_W'(SPARE_ROWS);
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      load_rows = load_rows - FREE_ROW_W'(i_repair.rows[slot].valid);
    end
    load_columns = FREE_COLUMN_W'(SPARE_COLUMNS);
    load_mask = '0;
    for (int slot = 0; slot < SPARE_COLUMNS; slot++) begin
      load_columns = load_columns - FREE_COLUMN_W'(i_repair.columns[slot].valid);
      if (i_repair.columns[slot].valid) begin
        load_mask = load_mask | (MEM_DATA_WIDTH'(1) << i_repair.columns[slot].bit_index);
      end
    end
  end

  // matches against the entries
  always_comb begin
    row_covered = 1'b0;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      row_covered = row_covered | (must_rows_r[slot].valid && must_rows_r[slot].row == row_r);
    end
    row_count   = '0;
    bit_entries = '0;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      row_match[entry] = cam_r[entry].valid && cam_r[entry].row == row_r;
      bit_match[entry] = cam_r[entry].valid && cam_r[entry].bit_index == bit_r;
      // entries whose bit the word repeats are counted once, with the word
      row_count = row_count + ROW_COUNT_W'(row_match[entry] && !bits_r[cam_r[entry].bit_index]);
      bit_entries = bit_entries + (CAM_COUNT_W + 1)'(bit_match[entry]);
    end
    present = |(row_match & bit_match);
  end

  // An entry is stable while its bit and its row are both within the free
  // spares, because a read that repeats it then passes both must-repair
  // checks without a change. A spare taken by another entry can break this.
  always_comb begin
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      logic [CAM_COUNT_W-1:0] same_row;
      logic [CAM_COUNT_W-1:0] same_bit;
      same_row = '0;
      same_bit = '0;
      for (int other = 0; other < CAM_DEPTH; other++) begin
        same_row = same_row + CAM_COUNT_W'(cam_r[other].valid
                                           && cam_r[other].row == cam_r[entry].row);
        same_bit = same_bit + CAM_COUNT_W'(cam_r[other].valid
                                           && cam_r[other].bit_index == cam_r[entry].bit_index);
      end
      stable[entry] = cam_r[entry].valid
          && (CAM_COUNT_W + 1)'(same_row) <= (CAM_COUNT_W + 1)'(free_columns_r)
          && (CAM_COUNT_W + 1)'(same_bit) <= (CAM_COUNT_W + 1)'(free_rows_r);
    end
  end

  // lookup against the stable entries
  always_comb begin
    lookup_held = '0;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      lookup_hit[entry] = stable_r[entry] && cam_r[entry].row == i_lookup_row;
      if (lookup_hit[entry]) begin
        lookup_held = lookup_held | (MEM_DATA_WIDTH'(1) << cam_r[entry].bit_index);
      end
    end
    o_lookup_covered = 1'b0;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      o_lookup_covered = o_lookup_covered
          | (must_rows_r[slot].valid && must_rows_r[slot].row == i_lookup_row);
    end
  end

  assign o_lookup_remaining = i_lookup_bits & ~used_columns_r & ~lookup_held;

  // The stable flags trail the entries by a cycle, so a lookup is only
  // valid once the CAM has been idle for a full cycle.
  assign o_settled = state_r == CAM_IDLE && quiet_r;

  assign lowest = lowest_bit(bits_r);

  // word processing
  always_comb begin
    state_nxt = state_r;
    cam_nxt = cam_r;
    count_nxt = count_r;
    free_rows_nxt = free_rows_r;
    free_columns_nxt = free_columns_r;
    used_columns_nxt = used_columns_r;
    must_columns_nxt = must_columns_r;
    must_rows_nxt = must_rows_r;
    unrepairable_nxt = unrepairable_r;
    overflow_nxt = overflow_r;
    bits_nxt = bits_r;
    bit_nxt = bit_r;
    drop_nxt = drop_r;
    keep = '1;
    compact = 1'b0;
    done = 1'b0;

    case (state_r)
      CAM_IDLE: begin
        if (i_word) begin
          bits_nxt  = i_word_bits;
          state_nxt = CAM_EVAL;
        end
      end

      // bits under a used column, and rows already given a spare row
      CAM_EVAL: begin
        bits_nxt  = bits_r & ~used_columns_r;
        drop_nxt  = row_covered;
        state_nxt = CAM_COUNT;
      end

      CAM_COUNT: begin
        drop_nxt  = drop_r || !lowest[BIT_W];
        bit_nxt   = lowest[BIT_W-1:0];
        bits_nxt  = bits_r & ~(MEM_DATA_WIDTH'(1) << lowest[BIT_W-1:0]);
        state_nxt = CAM_DECIDE;
      end

      CAM_DECIDE: begin
        if (drop_r) begin
          done = 1'b1;
          state_nxt = CAM_IDLE;
        end else if ((SAT_W + 1)'(bit_count_r) + (SAT_W + 1)'(row_count_r)
                     > (SAT_W + 1)'(free_columns_r)) begin
          // must-repair row
          done = 1'b1;
          state_nxt = CAM_IDLE;
          if (free_rows_r == '0) begin
            unrepairable_nxt = 1'b1;
          end else begin
            free_rows_nxt = free_rows_r - 1'b1;
            if (must_rows_r[0].valid) begin
              must_rows_nxt[1] = '{valid: 1'b1, row: row_r};
            end else begin
              must_rows_nxt[0] = '{valid: 1'b1, row: row_r};
            end
            keep = ~row_match;
            compact = 1'b1;
          end
        end else begin
          state_nxt = CAM_APPLY;
        end
      end

      CAM_APPLY: begin
        if (!present && count_r == CAM_COUNT_W'(CAM_DEPTH)) begin
          overflow_nxt = 1'b1;
          unrepairable_nxt = 1'b1;
          done = 1'b1;
          state_nxt = CAM_IDLE;
        end else if (bit_entries + (CAM_COUNT_W + 1)'(!present)
                     > (CAM_COUNT_W + 1)'(free_rows_r)) begin
          // must-repair column
          if (free_columns_r == '0) begin
            unrepairable_nxt = 1'b1;
            done = 1'b1;
            state_nxt = CAM_IDLE;
          end else begin
            free_columns_nxt = free_columns_r - 1'b1;
            used_columns_nxt = used_columns_r | (MEM_DATA_WIDTH'(1) << bit_r);
            must_columns_nxt = must_columns_r | (MEM_DATA_WIDTH'(1) << bit_r);
            keep = ~bit_match;
            compact = 1'b1;
          end
        end else if (!present) begin
          cam_nxt[count_r[CAM_COUNT_W-2:0]] = '{valid: 1'b1, row: row_r, bit_index: bit_r};
          count_nxt = count_r + 1'b1;
        end
        if (state_nxt == CAM_APPLY) begin
          if (lowest[BIT_W]) begin
            bit_nxt  = lowest[BIT_W-1:0];
            bits_nxt = bits_r & ~(MEM_DATA_WIDTH'(1) << lowest[BIT_W-1:0]);
          end else begin
            done = 1'b1;
            state_nxt = CAM_IDLE;
          end
        end
      end

      default: state_nxt = CAM_IDLE;
    endcase

    // delete entries, keeping the order of insertion
    position = '0;
    if (compact) begin
      cam_nxt = '0;
      for (int entry = 0; entry < CAM_DEPTH; entry++) begin
        if (cam_r[entry].valid && keep[entry]) begin
          cam_nxt[position[CAM_COUNT_W-2:0]] = cam_r[entry];
          position = position + 1'b1;
        end
      end
      count_nxt = position;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= CAM_IDLE;
      cam_r <= '0;
      count_r <= '0;
      free_rows_r <= FREE_ROW_W'(SPARE_ROWS);
      free_columns_r <= FREE_COLUMN_W'(SPARE_COLUMNS);
      used_columns_r <= '0;
      must_columns_r <= '0;
      must_rows_r <= '0;
      unrepairable_r <= 1'b0;
      overflow_r <= 1'b0;
      drop_r <= 1'b0;
    end else if (i_load) begin
      state_r <= CAM_IDLE;
      cam_r <= '0;
      count_r <= '0;
      free_rows_r <= load_rows;
      free_columns_r <= load_columns;
      used_columns_r <= load_mask;
      must_columns_r <= '0;
      must_rows_r <= '0;
      unrepairable_r <= 1'b0;
      overflow_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      cam_r <= cam_nxt;
      count_r <= count_nxt;
      free_rows_r <= free_rows_nxt;
      free_columns_r <= free_columns_nxt;
      used_columns_r <= used_columns_nxt;
      must_columns_r <= must_columns_nxt;
      must_rows_r <= must_rows_nxt;
      unrepairable_r <= unrepairable_nxt;
      overflow_r <= overflow_nxt;
      drop_r <= drop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_load) begin
      stable_r <= '0;
      quiet_r  <= 1'b0;
    end else begin
      stable_r <= stable;
      quiet_r  <= state_r == CAM_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    bits_r <= bits_nxt;
    bit_r  <= bit_nxt;
    if (state_r == CAM_IDLE && i_word) begin
      row_r <= i_word_row;
    end
    if (state_r == CAM_EVAL) begin
      row_count_r <= row_count;
    end
    if (state_r == CAM_COUNT) begin
      bit_count_r <= saturated_count(bits_r);
    end
  end

  // outputs
  always_comb begin
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      o_entry_valid[entry] = cam_r[entry].valid;
      o_entry_row[entry]   = cam_r[entry].row;
      o_entry_bit[entry]   = cam_r[entry].bit_index;
    end
  end

  assign o_done = done;
  assign o_free_rows = free_rows_r;
  assign o_free_columns = free_columns_r;
  assign o_must_rows = must_rows_r;
  assign o_must_columns = must_columns_r;
  assign o_pending = count_r != '0 || must_rows_r[0].valid || must_columns_r != '0;
  assign o_unrepairable = unrepairable_r;
  assign o_overflow = overflow_r;

`ifndef SYNTHESIS
  // entries stay packed in insertion order
  for (genvar entry = 0; entry < CAM_DEPTH; entry++) begin : g_packed_check
    a_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cam_r[entry].valid == (CAM_COUNT_W'(entry) < count_r))
    else $error("mbst_bira_cam: entry %0d out of order", entry);
  end

  a_word_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word |-> state_r == CAM_IDLE && !i_load && !i_clear)
  else $error("mbst_bira_cam: word while busy");

  a_spares_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_rows_r <= FREE_ROW_W'(SPARE_ROWS) && free_columns_r <= FREE_COLUMN_W'(SPARE_COLUMNS))
  else $error("mbst_bira_cam: spare count out of range");
`endif

endmodule

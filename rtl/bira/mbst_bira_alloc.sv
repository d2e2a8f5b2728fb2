module mbst_bira_alloc #(
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int CAM_DEPTH = mbst_pkg::CAM_ENTRIES,
    localparam int ROW_W = MEM_ADDR_WIDTH,
    localparam int FREE_ROW_W = $clog2(mbst_pkg::SPARE_ROWS + 1),
    localparam int FREE_COLUMN_W = $clog2(mbst_pkg::SPARE_COLUMNS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic [CAM_DEPTH-1:0] i_entry_valid,
    input logic [CAM_DEPTH-1:0][ROW_W-1:0] i_entry_row,
    input logic [CAM_DEPTH-1:0][mbst_pkg::BIT_W-1:0] i_entry_bit,
    input logic [FREE_ROW_W-1:0] i_free_rows,
    input logic [FREE_COLUMN_W-1:0] i_free_columns,

    output logic o_done,
    output logic o_success,
    output mbst_pkg::spare_row_t [mbst_pkg::SPARE_ROWS-1:0] o_rows,
    output logic [CAM_DEPTH-1:0] o_column_entries
);

  import mbst_pkg::*;

  localparam int POSITION_W = $clog2(CAM_DEPTH);
  localparam int COUNT_W_LOCAL = $clog2(CAM_DEPTH + 1);

  // Candidates are listed by size, then in lexicographic order of the row
  // positions: the empty set, every single row, every pair of rows.
  typedef struct packed {
    logic [1:0] size;
    logic [POSITION_W-1:0] first;
    logic [POSITION_W-1:0] second;
  } candidate_t;

  typedef enum logic [1:0] {
    ALLOC_IDLE,
    ALLOC_MATCH,
    ALLOC_RANK,
    ALLOC_SEARCH
  } alloc_state_e;

  alloc_state_e state_r;

  // CAM copy
  logic [CAM_DEPTH-1:0] valid_r;
  logic [CAM_DEPTH-1:0][ROW_W-1:0] row_r;
  logic [CAM_DEPTH-1:0][BIT_W-1:0] bit_r;
  logic [FREE_ROW_W-1:0] free_rows_r;
  logic [FREE_COLUMN_W-1:0] free_columns_r;

  // match tables
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_row;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_row_r;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_bit;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_bit_r;
  logic [CAM_DEPTH-1:0] oldest;
  logic [CAM_DEPTH-1:0] oldest_r;

  // row list: entries by row position, and the row at each position
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] in_position;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] in_position_r;
  logic [CAM_DEPTH-1:0][ROW_W-1:0] position_row;
  logic [CAM_DEPTH-1:0][ROW_W-1:0] position_row_r;
  logic [COUNT_W_LOCAL-1:0] row_total;
  logic one_row_r;
  logic two_rows_r;
  logic [POSITION_W-1:0] last_position_r;

  // enumeration
  logic issue_r;
  candidate_t candidate_r;
  candidate_t following;
  logic last_candidate;

  // stage 1: entries left after the candidate rows
  logic [CAM_DEPTH-1:0] remaining;
  logic stage1_valid_r;
  logic stage1_last_r;
  candidate_t stage1_candidate_r;
  logic [CAM_DEPTH-1:0] stage1_remaining_r;

  // stage 2: one entry per distinct bit, and the column count
  logic [CAM_DEPTH-1:0] distinct;
  logic [COUNT_W_LOCAL-1:0] distinct_count;
  logic fits;
  logic stage2_valid_r;
  logic stage2_last_r;
  logic stage2_fits_r;
  candidate_t stage2_candidate_r;
  logic [CAM_DEPTH-1:0] stage2_distinct_r;
  logic finish;

  // results
  logic done_r;
  logic success_r;
  spare_row_t [SPARE_ROWS-1:0] rows_r;
  logic [CAM_DEPTH-1:0] column_entries_r;

  // match tables
  always_comb begin
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      oldest[entry] = valid_r[entry];
      for (int other = 0; other < CAM_DEPTH; other++) begin
        same_row[entry][other] = valid_r[other] && row_r[other] == row_r[entry];
        same_bit[entry][other] = other < entry && bit_r[other] == bit_r[entry];
        if (other < entry && same_row[entry][other]) begin
          oldest[entry] = 1'b0;
        end
      end
    end
  end

  // row positions, in order of each row's oldest entry
  always_comb begin
    logic [CAM_DEPTH-1:0][COUNT_W_LOCAL-1:0] rank;
    row_total = '0;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      rank[entry] = row_total;
      row_total   = row_total + COUNT_W_LOCAL'(oldest_r[entry]);
    end
    in_position  = '0;
    position_row = '0;
    for (int other = 0; other < CAM_DEPTH; other++) begin
      for (int position = 0; position < CAM_DEPTH; position++) begin
        if (oldest_r[other] && rank[other] == COUNT_W_LOCAL'(position)) begin
          position_row[position] = position_row[position] | row_r[other];
          for (int entry = 0; entry < CAM_DEPTH; entry++) begin
            in_position[entry][position] = in_position[entry][position] | same_row_r[entry][other];
          end
        end
      end
    end
  end

  // Only positions that hold a row are enumerated, and only as many rows as
  // are free, so every candidate is one the exhaustive search tries.
  always_comb begin
    following = candidate_r;
    last_candidate = 1'b0;
    case (candidate_r.size)
      2'd0: begin
        following.size  = 2'd1;
        following.first = '0;
        last_candidate  = !one_row_r;
      end
      2'd1: begin
        if (candidate_r.first != last_position_r) begin
          following.first = candidate_r.first + 1'b1;
        end else begin
          following.size   = 2'd2;
          following.first  = '0;
          following.second = POSITION_W'(1);
          last_candidate   = !two_rows_r;
        end
      end
      default: begin
        if (candidate_r.second != last_position_r) begin
          following.second = candidate_r.second + 1'b1;
        end else begin
          following.first  = candidate_r.first + 1'b1;
          following.second = candidate_r.first + POSITION_W'(2);
          last_candidate   = candidate_r.first + 1'b1 == last_position_r;
        end
      end
    endcase
  end

  // stage 1
  always_comb begin
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      remaining[entry] = valid_r[entry]
          && !(candidate_r.size != 2'd0 && in_position_r[entry][candidate_r.first])
          && !(candidate_r.size == 2'd2 && in_position_r[entry][candidate_r.second]);
    end
  end

  // stage 2
  always_comb begin
    distinct_count = '0;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      distinct[entry] = stage1_remaining_r[entry] && !(|(same_bit_r[entry] & stage1_remaining_r));
      distinct_count  = distinct_count + COUNT_W_LOCAL'(distinct[entry]);
    end
    fits = (COUNT_W_LOCAL + 1)'(distinct_count) <= (COUNT_W_LOCAL + 1)'(free_columns_r);
  end

  // Candidates leave stage 2 in enumeration order, so the first one that fits
  // wins and the younger ones still in the pipeline are dropped.
  assign finish = stage2_valid_r && (stage2_fits_r || stage2_last_r);

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ALLOC_IDLE;
      issue_r <= 1'b0;
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      done_r <= 1'b0;
      success_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ALLOC_IDLE: begin
          if (i_start) begin
            state_r <= ALLOC_MATCH;
          end
        end
        ALLOC_MATCH: begin
          state_r <= ALLOC_RANK;
        end
        ALLOC_RANK: begin
          issue_r <= 1'b1;
          state_r <= ALLOC_SEARCH;
        end
        ALLOC_SEARCH: begin
          if (finish) begin
            issue_r <= 1'b0;
            stage1_valid_r <= 1'b0;
            stage2_valid_r <= 1'b0;
            done_r <= 1'b1;
            success_r <= stage2_fits_r;
            state_r <= ALLOC_IDLE;
          end else begin
            if (last_candidate) begin
              issue_r <= 1'b0;
            end
            stage1_valid_r <= issue_r;
            stage2_valid_r <= stage1_valid_r;
          end
        end
        default: state_r <= ALLOC_IDLE;
      endcase
    end
  end

  // datapath
  always_ff @(posedge i_clk) begin
    if (state_r == ALLOC_IDLE && i_start) begin
      valid_r <= i_entry_valid;
      row_r <= i_entry_row;
      bit_r <= i_entry_bit;
      free_rows_r <= i_free_rows;
      free_columns_r <= i_free_columns;
    end

    if (state_r == ALLOC_MATCH) begin
      same_row_r <= same_row;
      same_bit_r <= same_bit;
      oldest_r   <= oldest;
    end

    if (state_r == ALLOC_RANK) begin
      in_position_r <= in_position;
      position_row_r <= position_row;
      one_row_r <= free_rows_r != '0 && row_total != '0;
      two_rows_r <= free_rows_r > FREE_ROW_W'(1) && row_total > COUNT_W_LOCAL'(1);
      last_position_r <= POSITION_W'(row_total - 1'b1);
      candidate_r <= '0;
    end else if (issue_r) begin
      candidate_r <= following;
    end

    stage1_last_r <= last_candidate;
    stage1_candidate_r <= candidate_r;
    stage1_remaining_r <= remaining;

    stage2_last_r <= stage1_last_r;
    stage2_fits_r <= fits;
    stage2_candidate_r <= stage1_candidate_r;
    stage2_distinct_r <= distinct;

    if (finish) begin
      rows_r <= '0;
      column_entries_r <= '0;
      if (stage2_fits_r) begin
        column_entries_r <= stage2_distinct_r;
        if (stage2_candidate_r.size != 2'd0) begin
          rows_r[0] <= '{valid: 1'b1, row: position_row_r[stage2_candidate_r.first]};
        end
        if (stage2_candidate_r.size == 2'd2) begin
          rows_r[1] <= '{valid: 1'b1, row: position_row_r[stage2_candidate_r.second]};
        end
      end
    end
  end

  assign o_done = done_r;
  assign o_success = success_r;
  assign o_rows = rows_r;
  assign o_column_entries = column_entries_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ALLOC_IDLE)
  else $error("mbst_bira_alloc: start while searching");

  a_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ALLOC_SEARCH && issue_r |-> (FREE_ROW_W + 1)'(candidate_r.size) <= (FREE_ROW_W + 1)'(
      free_rows_r
  ) && (candidate_r.size == 2'd0 || candidate_r.first <= last_position_r) && (candidate_r.size != 2'd2
      || candidate_r.first < candidate_r.second && candidate_r.second <= last_position_r))
  else $error("mbst_bira_alloc: search ran past its last candidate");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("mbst_bira_alloc: done held for more than one cycle");
`endif

endmodule

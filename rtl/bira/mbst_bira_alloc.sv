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

  // Candidates are listed by size, then in lexicographic order of the row
  // positions: the empty set, every single row, every pair of rows.
  localparam int PAIRS = CAM_DEPTH * (CAM_DEPTH - 1) / 2;
  localparam int CANDIDATES = 1 + CAM_DEPTH + PAIRS;
  localparam int CANDIDATE_W = $clog2(CANDIDATES);
  localparam int POSITION_W = $clog2(CAM_DEPTH);
  localparam int COUNT_W_LOCAL = $clog2(CAM_DEPTH + 1);

  typedef struct packed {
    logic [1:0] size;
    logic [POSITION_W-1:0] first;
    logic [POSITION_W-1:0] second;
  } candidate_t;

  typedef enum logic [1:0] {
    ALLOC_IDLE,
    ALLOC_PREPARE,
    ALLOC_SEARCH
  } alloc_state_e;

  typedef struct packed {
    logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] position_onehot;
    logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_bit;
    logic [CAM_DEPTH-1:0][ROW_W-1:0] position_row;
    logic [COUNT_W_LOCAL-1:0] row_total;
  } row_list_t;

  function automatic candidate_t [CANDIDATES-1:0] candidate_table();
    candidate_t [CANDIDATES-1:0] table_entries;
    int index;
    table_entries = '0;
    for (int first = 0; first < CAM_DEPTH; first++) begin
      table_entries[1+first].size  = 2'd1;
      table_entries[1+first].first = POSITION_W'(first);
    end
    index = 1 + CAM_DEPTH;
    for (int first = 0; first < CAM_DEPTH; first++) begin
      for (int second = first + 1; second < CAM_DEPTH; second++) begin
        table_entries[index].size = 2'd2;
        table_entries[index].first = POSITION_W'(first);
        table_entries[index].second = POSITION_W'(second);
        index = index + 1;
      end
    end
    return table_entries;
  endfunction

  localparam candidate_t [CANDIDATES-1:0] CANDIDATE_TABLE = candidate_table();

  // distinct rows in order of their earliest entry, and equal bits
  function automatic row_list_t row_list(input logic [CAM_DEPTH-1:0] valid,
                                         input logic [CAM_DEPTH-1:0][ROW_W-1:0] rows,
                                         input logic [CAM_DEPTH-1:0][BIT_W-1:0] bits);
    row_list_t list;
    logic [CAM_DEPTH-1:0] first_row;
    logic [CAM_DEPTH-1:0][COUNT_W_LOCAL-1:0] rank;
    logic [COUNT_W_LOCAL-1:0] count;
    list  = '0;
    count = '0;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      first_row[entry] = valid[entry];
      for (int earlier = 0; earlier < entry; earlier++) begin
        if (valid[earlier] && rows[earlier] == rows[entry]) begin
          first_row[entry] = 1'b0;
        end
      end
      rank[entry] = count;
      if (first_row[entry]) begin
        list.position_row[count[POSITION_W-1:0]] = rows[entry];
        count = count + 1'b1;
      end
    end
    list.row_total = count;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      for (int other = 0; other < CAM_DEPTH; other++) begin
        if (valid[entry] && first_row[other] && rows[other] == rows[entry]) begin
          list.position_onehot[entry] = CAM_DEPTH'(1) << rank[other];
        end
        list.same_bit[entry][other] = other < entry && bits[other] == bits[entry];
      end
    end
    return list;
  endfunction

  alloc_state_e state_r;
  logic [CANDIDATE_W-1:0] index_r;
  logic [CANDIDATE_W-1:0] last_index;

  // row list, registered at the start of the search
  row_list_t list_r;
  logic [CAM_DEPTH-1:0] valid_r;
  logic [FREE_ROW_W-1:0] free_rows_r;
  logic [FREE_COLUMN_W-1:0] free_columns_r;

  // candidate evaluation
  candidate_t current;
  logic [CAM_DEPTH-1:0] chosen;
  logic legal;
  logic [CAM_DEPTH-1:0] remaining;
  logic [CAM_DEPTH-1:0] distinct;
  logic [COUNT_W_LOCAL-1:0] distinct_count;
  logic fits;
  logic result_valid_r;
  logic result_fits_r;
  logic [CANDIDATE_W-1:0] result_index_r;
  logic search_done;
  candidate_t result_r;
  logic [CAM_DEPTH-1:0] result_distinct_r;

  // evaluation of one candidate a cycle
  assign current = CANDIDATE_TABLE[index_r];

  always_comb begin
    chosen = '0;
    if (current.size >= 2'd1) begin
      chosen[current.first] = 1'b1;
    end
    if (current.size == 2'd2) begin
      chosen[current.second] = 1'b1;
    end
    legal = (FREE_ROW_W + 1)'(current.size) <= (FREE_ROW_W + 1)'(free_rows_r)
      && (current.size == 2'd0 || COUNT_W_LOCAL'(current.first) < list_r.row_total)
      && (current.size != 2'd2 || COUNT_W_LOCAL'(current.second) < list_r.row_total);
    distinct_count = '0;
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      remaining[entry] = valid_r[entry] && !(|(list_r.position_onehot[entry] & chosen));
    end
    for (int entry = 0; entry < CAM_DEPTH; entry++) begin
      distinct[entry] = remaining[entry] && !(|(list_r.same_bit[entry] & remaining));
      distinct_count  = distinct_count + COUNT_W_LOCAL'(distinct[entry]);
    end
    fits = legal && (COUNT_W_LOCAL + 1)'(distinct_count) <= (COUNT_W_LOCAL + 1)'(free_columns_r);
  end

  // The search ends after the last candidate that the free rows allow.
  always_comb begin
    case (free_rows_r)
      FREE_ROW_W'(0): last_index = '0;
      FREE_ROW_W'(1): last_index = CANDIDATE_W'(CAM_DEPTH);
      default: last_index = CANDIDATE_W'(CANDIDATES - 1);
    endcase
  end

  assign search_done = state_r == ALLOC_SEARCH && result_valid_r
      && (result_fits_r || result_index_r == last_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ALLOC_IDLE;
      index_r <= '0;
      result_valid_r <= 1'b0;
      result_fits_r <= 1'b0;
      result_index_r <= '0;
    end else begin
      case (state_r)
        ALLOC_IDLE: begin
          if (i_start) begin
            state_r <= ALLOC_PREPARE;
          end
          result_valid_r <= 1'b0;
        end
        ALLOC_PREPARE: begin
          index_r <= '0;
          state_r <= ALLOC_SEARCH;
        end
        ALLOC_SEARCH: begin
          if (search_done) begin
            state_r <= ALLOC_IDLE;
            result_valid_r <= 1'b0;
          end else begin
            result_valid_r <= 1'b1;
            result_fits_r  <= fits;
            result_index_r <= index_r;
            if (index_r != last_index) begin
              index_r <= index_r + 1'b1;
            end
          end
        end
        default: state_r <= ALLOC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ALLOC_IDLE && i_start) begin
      valid_r <= i_entry_valid;
      list_r <= row_list(i_entry_valid, i_entry_row, i_entry_bit);
      free_rows_r <= i_free_rows;
      free_columns_r <= i_free_columns;
    end
    if (state_r == ALLOC_SEARCH && !search_done) begin
      result_r <= current;
      result_distinct_r <= distinct;
    end
  end

  // result
  assign o_done = search_done;
  assign o_success = result_fits_r;
  assign o_column_entries = result_distinct_r;

  always_comb begin
    o_rows = '0;
    if (result_r.size >= 2'd1) begin
      o_rows[0] = '{valid: 1'b1, row: list_r.position_row[result_r.first]};
    end
    if (result_r.size == 2'd2) begin
      o_rows[1] = '{valid: 1'b1, row: list_r.position_row[result_r.second]};
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ALLOC_IDLE)
  else $error("mbst_bira_alloc: start while searching");

  a_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ALLOC_SEARCH |-> index_r <= last_index)
  else $error("mbst_bira_alloc: search ran past its last candidate");
`endif

endmodule

module mbst_march_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic issue,
  input logic query,
  input march_instr_t cur_r,
  input march_instr_t next_r,
  input logic [2:0] op_r,
  input macro_class_e class_r,
  input logic at_top,
  input logic [1:0] latency_r,
  input logic class_end,
  input logic o_mem_en,
  input logic o_mem_we,
  input logic o_mem_rd,
  input logic i_retire,
  input logic i_word_fail,
  input logic i_fail_valid,
  input logic i_fail_search
);

  // Issued operations by age, so that a search result can be traced back to its
  // expected outcome. Entry k holds the operation issued k + 1 cycles ago.
  localparam int DEPTH = 8;

  typedef struct packed {
    logic query;
    logic search;
    search_outcome_e outcome;
    logic at_top;
  } issued_t;

  march_op_t op;
  logic search;
  search_outcome_e outcome;
  issued_t history_r[DEPTH];
  issued_t retired;
  issued_t reported;

  assign op = cur_r.ops[op_r];
  assign search = cur_r.element == ELEMENT_BIT_WALK
      || (cur_r.element == ELEMENT_TCAM && op.action == ACTION_SEARCH);
  assign outcome = search_outcome_e'(op.mode);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 0; age < DEPTH; age++) begin
        history_r[age] <= '0;
      end
    end else begin
      history_r[0] <= '{
          query: issue && query,
          search: issue && search,
          outcome: outcome,
          at_top: at_top
      };
      for (int age = 1; age < DEPTH; age++) begin
        history_r[age] <= history_r[age-1];
      end
    end
  end

  // the compare stage takes a result latency + 4 cycles after the issue
  assign retired  = history_r[{1'b0, latency_r}+3'd3];
  assign reported = history_r[{1'b0, latency_r}+3'd4];

  // element types issued
  cp_element_one_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && cur_r.element == ELEMENT_ONE_PORT);
  cp_element_two_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && cur_r.element == ELEMENT_TWO_PORT);
  cp_element_tcam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && cur_r.element == ELEMENT_TCAM);
  cp_element_bit_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && cur_r.element == ELEMENT_BIT_WALK);

  // classes reached
  cp_class_sram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && class_r == MACRO_SRAM);
  cp_class_regfile :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && class_r == MACRO_REGFILE);
  cp_class_tcam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && class_r == MACRO_TCAM);

  // read of the next word beside the write of the current one
  cp_two_port_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd && o_mem_en && o_mem_we);

  // searches by expected outcome
  cp_search_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && search && outcome == OUTCOME_MISS);
  cp_search_hit_multi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && search && outcome == OUTCOME_HIT_MULTI);
  cp_search_hit_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && search && outcome == OUTCOME_HIT_SINGLE);
  cp_search_hit_multi_below :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && search && outcome == OUTCOME_HIT_MULTI_BELOW && !at_top);
  cp_search_hit_multi_below_highest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && search && outcome == OUTCOME_HIT_MULTI_BELOW && at_top);

  // failing searches by expected outcome
  cp_search_miss_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid && i_fail_search && reported.outcome == OUTCOME_MISS);
  cp_search_hit_multi_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid && i_fail_search && reported.outcome == OUTCOME_HIT_MULTI);
  cp_search_hit_single_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid && i_fail_search && reported.outcome == OUTCOME_HIT_SINGLE);
  cp_search_hit_multi_below_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid && i_fail_search && reported.outcome == OUTCOME_HIT_MULTI_BELOW);

  // failing reads by class
  cp_read_fail_regfile :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_fail && !retired.search && class_r == MACRO_REGFILE);
  cp_read_fail_tcam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_fail && !retired.search && class_r == MACRO_TCAM);

  // class lacks element, at the first element on a macro and at a later one
  cp_class_end_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && !issue);
  cp_class_end_later :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && issue);

  // class lacks element, by class and the element it lacks
  cp_class_end_sram_two_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && class_r == MACRO_SRAM && next_r.element == ELEMENT_TWO_PORT);
  cp_class_end_sram_tcam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && class_r == MACRO_SRAM && next_r.element == ELEMENT_TCAM);
  cp_class_end_sram_bit_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && class_r == MACRO_SRAM && next_r.element == ELEMENT_BIT_WALK);
  cp_class_end_regfile_tcam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && class_r == MACRO_REGFILE && next_r.element == ELEMENT_TCAM);
  cp_class_end_regfile_bit_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && class_r == MACRO_REGFILE && next_r.element == ELEMENT_BIT_WALK);
  cp_class_end_tcam_two_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    class_end && class_r == MACRO_TCAM && next_r.element == ELEMENT_TWO_PORT);

  // The history is only of use if it lines up with the compare stage.
  a_history_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> retired.query)
  else $error("mbst_march_cover: retired result without an operation in the history");

  a_history_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid |-> reported.search == i_fail_search)
  else $error("mbst_march_cover: failing search out of line with the history");

endmodule

module mbst_bira_engine_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic active_r,
  input logic word_take,
  input logic word_uncovered_r,
  input logic accept,
  input fail_entry_t i_fail,
  input logic end_start,
  input fail_entry_t entry_r,
  input logic run_uncovered_r,
  input logic test_repaired_r,
  input logic run_unrepairable_r
);

  logic run_end;

  assign run_end = end_start && entry_r.kind == FAIL_RUN_END;

  // uncovered fail words taken with repair enabled, reads and searches
  cp_bira_uncovered_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_fail.kind == FAIL_WORD && i_fail.uncovered && !i_fail.search && active_r);
  cp_bira_uncovered_search :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_fail.kind == FAIL_WORD && i_fail.uncovered && i_fail.search && active_r);
  cp_bira_uncovered_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take && word_uncovered_r && active_r);

  // run ends after uncovered failures, alone and beside a new repair or an unrepairable macro
  cp_bira_uncovered_run_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end && entry_r.uncovered && !run_uncovered_r && active_r);
  cp_bira_uncovered_repaired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end && run_uncovered_r && test_repaired_r && !run_unrepairable_r);
  cp_bira_uncovered_unrepairable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end && run_uncovered_r && run_unrepairable_r);

endmodule

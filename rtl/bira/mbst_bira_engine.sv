module mbst_bira_engine #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int GROUP_MACROS = mbst_pkg::GROUP_MACROS,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter logic [mbst_pkg::MACRO_CLASS_W-1:0] MACRO_CLASS = mbst_pkg::MACRO_CLASS_DEFAULT,
    localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1,
    localparam int MACRO_INDEX_W = GROUP_MACROS > 1 ? $clog2(GROUP_MACROS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fuse_program_enable,

    // test start
    input logic i_start_valid,
    input mbst_pkg::slot_start_t i_start,

    // fail stream and responses
    input logic i_fail_valid,
    output logic o_fail_ready,
    input mbst_pkg::fail_entry_t i_fail,
    output logic o_repair_valid,
    output mbst_pkg::repair_rsp_t o_repair,

    // repair RAM
    output logic [GROUP_INDEX_W-1:0] o_group,
    output logic o_mem_req,
    output logic o_mem_write,
    output logic [MACRO_INDEX_W-1:0] o_mem_macro,
    output mbst_pkg::repair_t o_mem_wdata,
    input logic i_mem_grant,
    input logic i_mem_valid,
    input mbst_pkg::repair_t i_mem_rdata,

    // chain of the group
    output logic o_chain_start,
    input  logic i_chain_done,

    // program requests
    output logic o_program_release,
    output logic [GROUP_MACROS-1:0] o_program_macros,
    output logic o_commit,
    output logic [MACRO_INDEX_W-1:0] o_commit_macro
);

  import mbst_pkg::*;

  localparam int ROW_W = MEM_ADDR_WIDTH;
  localparam int FREE_ROW_W = $clog2(SPARE_ROWS + 1);
  localparam int FREE_COLUMN_W = $clog2(SPARE_COLUMNS + 1);

  typedef enum logic [3:0] {
    BIRA_READY,
    BIRA_LOAD,
    BIRA_WORD_START,
    BIRA_WORD,
    BIRA_ALLOC,
    BIRA_COLUMNS,
    BIRA_WRITE,
    BIRA_CHAIN
  } bira_state_e;

  // masks of the bit positions whose index has bit k set
  function automatic logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] column_index_masks();
    logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] masks;
    for (int k = 0; k < BIT_W; k++) begin
      for (int bit_index = 0; bit_index < MEM_DATA_WIDTH; bit_index++) begin
        masks[k][bit_index] = ((bit_index >> k) & 1) == 1;
      end
    end
    return masks;
  endfunction

  localparam logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] INDEX_MASKS = column_index_masks();

  // lowest set bit: parallel prefix OR, then the one-hot position encoded
  function automatic logic [BIT_W:0] lowest_column(input logic [MEM_DATA_WIDTH-1:0] bits);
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

  // SRAM positions of a group
  function automatic logic [GROUP_MACROS-1:0] group_srams(input logic [PART_W-1:0] group);
    logic [GROUP_MACROS-1:0] srams;
    for (int macro = 0; macro < GROUP_MACROS; macro++) begin
      srams[macro] = 1'b0;
      for (int index = 0; index < NUM_GROUPS; index++) begin
        if (32'(group) == index) begin
          srams[macro] = macro_class_e'(MACRO_CLASS[2*(index*GROUP_MACROS+macro)+:2]) == MACRO_SRAM;
        end
      end
    end
    return srams;
  endfunction

  bira_state_e state_r;
  bira_state_e state_nxt;

  // test context
  logic [GROUP_INDEX_W-1:0] group_r;
  logic run_r;
  logic active_r;
  logic [3:0] column_bits_r;
  logic [GROUP_MACROS-1:0] pending_r;
  logic [GROUP_MACROS-1:0] srams_r;
  logic test_repaired_r;
  logic run_uncovered_r;
  logic run_new_r;
  logic run_unrepairable_r;
  logic run_overflow_r;

  // macro context
  logic loaded_r;
  logic had_fail_r;
  logic had_uncovered_r;
  repair_t repair_r;
  logic [MEM_DATA_WIDTH-1:0] new_columns_r;
  logic mem_wait_r;

  // response
  logic respond;
  repair_rsp_t response;
  logic response_valid_r;
  repair_rsp_t response_r;
  repair_rsp_t run_response_r;
  logic clear_macro;

  // fail stream intake
  logic ready_r;
  logic accept;
  logic skid_valid_r;
  logic skid_valid_nxt;
  fail_entry_t skid_r;

  // lookup stage
  logic entry_full_r;
  fail_entry_t entry_r;
  logic [ROW_W-1:0] lookup_row;
  logic entry_is_word;
  logic entry_free;
  logic entry_take;
  logic entry_move;

  // decision stage, failing reads only
  logic word_valid_r;
  logic [MACRO_INDEX_W-1:0] word_macro_r;
  logic [ROW_W-1:0] word_row_r;
  logic [MEM_DATA_WIDTH-1:0] word_bits_r;
  logic word_covered_r;
  logic word_uncovered_r;
  logic word_quiet;
  logic word_take;
  logic end_start;

  // CAM and allocation
  logic cam_load;
  logic cam_word;
  logic cam_done;
  logic [CAM_ENTRIES-1:0] entry_valid;
  logic [CAM_ENTRIES-1:0][ROW_W-1:0] entry_row;
  logic [CAM_ENTRIES-1:0][BIT_W-1:0] entry_bit;
  logic [FREE_ROW_W-1:0] free_rows;
  logic [FREE_COLUMN_W-1:0] free_columns;
  spare_row_t [SPARE_ROWS-1:0] must_rows;
  logic [MEM_DATA_WIDTH-1:0] must_columns;
  logic cam_pending;
  logic cam_unrepairable;
  logic cam_overflow;
  logic cam_settled;
  logic [MEM_DATA_WIDTH-1:0] lookup_remaining;
  logic lookup_covered;
  logic alloc_start;
  logic alloc_done;
  logic alloc_success;
  spare_row_t [SPARE_ROWS-1:0] alloc_rows;
  logic [CAM_ENTRIES-1:0] column_entries;

  // new repair word
  repair_t filled;
  logic [MEM_DATA_WIDTH-1:0] chosen_columns;
  logic [BIT_W:0] next_column;
  logic [$clog2(SPARE_COLUMNS)-1:0] empty_slot;
  logic empty_found;
  repair_outcome_e run_outcome;

  // intake
  assign accept = ready_r && i_fail_valid;
  assign lookup_row = ROW_W'(entry_r.address >> column_bits_r);
  assign entry_is_word = entry_r.kind == FAIL_WORD;
  assign word_quiet = word_covered_r || word_bits_r == '0;

  // A read waits in the lookup stage until the CAM has settled, because a
  // lookup made while a read before it changes the CAM would be stale.
  assign entry_move = entry_full_r && entry_is_word && (!word_valid_r || word_take) && cam_settled;
  assign entry_free = !entry_full_r || entry_move || entry_take;

  // The ready is registered, so a stall is seen a cycle late and the read
  // accepted in that cycle waits in the skid register.
  assign skid_valid_nxt = skid_valid_r ? !entry_free : accept && !entry_free;

  mbst_bira_cam #(
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
      .CAM_DEPTH(CAM_ENTRIES)
  ) u_cam (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear_macro),
      .i_load(cam_load),
      .i_repair(i_mem_rdata),
      .i_lookup_row(lookup_row),
      .i_lookup_bits(entry_r.bits),
      .o_lookup_remaining(lookup_remaining),
      .o_lookup_covered(lookup_covered),
      .o_settled(cam_settled),
      .i_word(cam_word),
      .i_word_row(word_row_r),
      .i_word_bits(word_bits_r),
      .o_done(cam_done),
      .o_entry_valid(entry_valid),
      .o_entry_row(entry_row),
      .o_entry_bit(entry_bit),
      .o_free_rows(free_rows),
      .o_free_columns(free_columns),
      .o_must_rows(must_rows),
      .o_must_columns(must_columns),
      .o_pending(cam_pending),
      .o_unrepairable(cam_unrepairable),
      .o_overflow(cam_overflow)
  );

  mbst_bira_alloc #(
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .CAM_DEPTH(CAM_ENTRIES)
  ) u_alloc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(alloc_start),
      .i_entry_valid(entry_valid),
      .i_entry_row(entry_row),
      .i_entry_bit(entry_bit),
      .i_free_rows(free_rows),
      .i_free_columns(free_columns),
      .o_done(alloc_done),
      .o_success(alloc_success),
      .o_rows(alloc_rows),
      .o_column_entries(column_entries)
  );

  // rows of the new repair: must-repair rows, then the chosen rows
  always_comb begin
    spare_row_t [2*SPARE_ROWS-1:0] candidates;
    int taken;
    int count;
    candidates = '0;
    count = 0;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      if (must_rows[slot].valid) begin
        candidates[count] = must_rows[slot];
        count = count + 1;
      end
    end
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      if (alloc_rows[slot].valid) begin
        candidates[count] = alloc_rows[slot];
        count = count + 1;
      end
    end
    filled = repair_r;
    taken  = 0;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      if (!repair_r.rows[slot].valid) begin
        filled.rows[slot] = candidates[taken];
        taken = taken + 1;
      end
    end
    chosen_columns = must_columns;
    for (int entry = 0; entry < CAM_ENTRIES; entry++) begin
      if (column_entries[entry]) begin
        chosen_columns = chosen_columns | (MEM_DATA_WIDTH'(1) << entry_bit[entry]);
      end
    end
  end

  // columns of the new repair, lowest bit into the lowest empty slot
  assign next_column = lowest_column(new_columns_r);

  always_comb begin
    empty_slot  = '0;
    empty_found = 1'b0;
    for (int slot = SPARE_COLUMNS - 1; slot >= 0; slot--) begin
      if (!repair_r.columns[slot].valid) begin
        empty_slot  = ($clog2(SPARE_COLUMNS))'(slot);
        empty_found = 1'b1;
      end
    end
  end

  // run outcome
  always_comb begin
    if (run_unrepairable_r) begin
      run_outcome = REPAIR_UNREPAIRABLE;
    end else if (test_repaired_r) begin
      run_outcome = REPAIR_REPAIRED;
    end else if ((!active_r && entry_r.run_failed) || entry_r.uncovered || run_uncovered_r) begin
      run_outcome = REPAIR_DISABLED;
    end else begin
      run_outcome = REPAIR_NONE;
    end
  end

  // control
  always_comb begin
    state_nxt = state_r;
    respond = 1'b0;
    response = '0;
    clear_macro = 1'b0;
    cam_load = 1'b0;
    cam_word = 1'b0;
    alloc_start = 1'b0;
    o_chain_start = 1'b0;
    o_program_release = 1'b0;
    o_commit = 1'b0;
    word_take = 1'b0;
    entry_take = 1'b0;
    end_start = 1'b0;

    case (state_r)
      // failing reads first, end entries once the reads ahead are done
      BIRA_READY: begin
        if (word_valid_r) begin
          if (!active_r || word_uncovered_r || cam_unrepairable || (loaded_r && word_quiet)) begin
            word_take = 1'b1;
          end else if (!loaded_r) begin
            state_nxt = BIRA_LOAD;
          end else begin
            cam_word  = 1'b1;
            state_nxt = BIRA_WORD;
          end
        end else if (entry_full_r && !entry_is_word) begin
          end_start  = 1'b1;
          entry_take = 1'b1;
          case (entry_r.kind)
            FAIL_MACRO_END: begin
              if (!active_r) begin
                respond = 1'b1;
                response.outcome = had_fail_r ? REPAIR_DISABLED : REPAIR_NONE;
                clear_macro = 1'b1;
              end else if (cam_unrepairable) begin
                respond = 1'b1;
                response.outcome = REPAIR_UNREPAIRABLE;
                response.cam_overflow = cam_overflow;
                clear_macro = 1'b1;
              end else if (!loaded_r || !cam_pending) begin
                respond = 1'b1;
                response.outcome = had_uncovered_r ? REPAIR_DISABLED : REPAIR_NONE;
                clear_macro = 1'b1;
              end else begin
                alloc_start = 1'b1;
                entry_take  = 1'b0;
                state_nxt   = BIRA_ALLOC;
              end
            end
            default: begin
              clear_macro = 1'b1;
              o_program_release = run_r && entry_r.run_passed && i_fuse_program_enable;
              if (run_new_r) begin
                o_chain_start = 1'b1;
                entry_take = 1'b0;
                state_nxt = BIRA_CHAIN;
              end else begin
                respond = 1'b1;
                response.outcome = run_outcome;
                response.cam_overflow = run_overflow_r;
              end
            end
          endcase
        end
      end

      BIRA_LOAD: begin
        if (mem_wait_r && i_mem_valid) begin
          cam_load  = 1'b1;
          state_nxt = BIRA_WORD_START;
        end
      end

      BIRA_WORD_START: begin
        cam_word  = 1'b1;
        state_nxt = BIRA_WORD;
      end

      BIRA_WORD: begin
        if (cam_done) begin
          word_take = 1'b1;
          state_nxt = BIRA_READY;
        end
      end

      BIRA_ALLOC: begin
        if (alloc_done) begin
          if (alloc_success) begin
            state_nxt = BIRA_COLUMNS;
          end else begin
            respond = 1'b1;
            response.outcome = REPAIR_UNREPAIRABLE;
            clear_macro = 1'b1;
            entry_take = 1'b1;
            state_nxt = BIRA_READY;
          end
        end
      end

      BIRA_COLUMNS: begin
        if (!next_column[BIT_W]) begin
          state_nxt = BIRA_WRITE;
        end
      end

      BIRA_WRITE: begin
        if (i_mem_grant) begin
          o_commit = 1'b1;
          respond = 1'b1;
          response.outcome = REPAIR_REPAIRED;
          response.new_repair = 1'b1;
          clear_macro = 1'b1;
          entry_take = 1'b1;
          state_nxt = BIRA_READY;
        end
      end

      BIRA_CHAIN: begin
        if (i_chain_done) begin
          respond = 1'b1;
          response = run_response_r;
          entry_take = 1'b1;
          state_nxt = BIRA_READY;
        end
      end

      default: state_nxt = BIRA_READY;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BIRA_READY;
      ready_r <= 1'b0;
      skid_valid_r <= 1'b0;
      entry_full_r <= 1'b0;
      word_valid_r <= 1'b0;
      group_r <= '0;
      run_r <= 1'b0;
      active_r <= 1'b0;
      column_bits_r <= '0;
      pending_r <= '0;
      srams_r <= '0;
      test_repaired_r <= 1'b0;
      run_uncovered_r <= 1'b0;
      run_new_r <= 1'b0;
      run_unrepairable_r <= 1'b0;
      run_overflow_r <= 1'b0;
      loaded_r <= 1'b0;
      had_fail_r <= 1'b0;
      had_uncovered_r <= 1'b0;
      mem_wait_r <= 1'b0;
      response_valid_r <= 1'b0;
      response_r <= '0;
      run_response_r <= '0;
    end else begin
      state_r <= state_nxt;
      ready_r <= !skid_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      if (entry_free) begin
        entry_full_r <= skid_valid_r || accept;
      end
      if (entry_move) begin
        word_valid_r <= 1'b1;
      end else if (word_take) begin
        word_valid_r <= 1'b0;
      end
      response_valid_r <= respond;
      if (respond) begin
        response_r <= response;
      end

      // test start
      if (i_start_valid) begin
        group_r <= GROUP_INDEX_W'(i_start.desc.common.target);
        run_r <= i_start.run;
        active_r <= i_start.desc.fields.mbist.repair_enable;
        column_bits_r <= i_start.desc.fields.mbist.column_bits;
        srams_r <= group_srams(i_start.desc.common.target);
        run_uncovered_r <= 1'b0;
        run_new_r <= 1'b0;
        run_unrepairable_r <= 1'b0;
        run_overflow_r <= 1'b0;
        if (!i_start.run) begin
          pending_r <= '0;
          test_repaired_r <= 1'b0;
        end
      end

      // macro bookkeeping
      if (word_take) begin
        had_fail_r <= 1'b1;
      end
      if (word_take && word_uncovered_r) begin
        had_uncovered_r <= 1'b1;
        run_uncovered_r <= 1'b1;
      end
      if (cam_load) begin
        loaded_r <= 1'b1;
      end
      if (clear_macro || i_start_valid) begin
        loaded_r <= 1'b0;
        had_fail_r <= 1'b0;
        had_uncovered_r <= 1'b0;
      end

      // run bookkeeping
      if (end_start && entry_r.kind == FAIL_MACRO_END && active_r && cam_unrepairable) begin
        run_unrepairable_r <= 1'b1;
        run_overflow_r <= run_overflow_r | cam_overflow;
      end
      if (state_r == BIRA_ALLOC && alloc_done && !alloc_success) begin
        run_unrepairable_r <= 1'b1;
      end
      if (o_commit) begin
        run_new_r <= 1'b1;
        test_repaired_r <= 1'b1;
        if (!run_r) begin
          pending_r[entry_r.macro] <= 1'b1;
        end
      end
      if (end_start && entry_r.kind == FAIL_RUN_END) begin
        if (run_r) begin
          pending_r <= '0;
        end
        run_response_r <= '{
            new_repair: run_new_r,
            cam_overflow: run_overflow_r,
            outcome: run_outcome
        };
      end

      // repair RAM access
      if (o_mem_req && i_mem_grant) begin
        mem_wait_r <= !o_mem_write;
      end else if (mem_wait_r && i_mem_valid) begin
        mem_wait_r <= 1'b0;
      end
    end
  end

  // stage data and repair word
  always_ff @(posedge i_clk) begin
    if (accept && !entry_free) begin
      skid_r <= i_fail;
    end
    if (entry_free) begin
      entry_r <= skid_valid_r ? skid_r : i_fail;
    end
    if (entry_move) begin
      word_macro_r <= MACRO_INDEX_W'(entry_r.macro);
      word_row_r <= lookup_row;
      word_bits_r <= lookup_remaining;
      word_covered_r <= lookup_covered;
      word_uncovered_r <= entry_r.uncovered || entry_r.search || !srams_r[entry_r.macro];
    end
    if (cam_load) begin
      repair_r <= i_mem_rdata;
    end else if (state_r == BIRA_ALLOC && alloc_done && alloc_success) begin
      repair_r <= filled;
    end else if (state_r == BIRA_COLUMNS && next_column[BIT_W]) begin
      repair_r.columns[empty_slot] <= '{valid: 1'b1, bit_index: next_column[BIT_W-1:0]};
    end
    if (state_r == BIRA_ALLOC && alloc_done) begin
      new_columns_r <= chosen_columns;
    end else if (state_r == BIRA_COLUMNS && next_column[BIT_W]) begin
      new_columns_r <= new_columns_r & ~(MEM_DATA_WIDTH'(1) << next_column[BIT_W-1:0]);
    end
  end

  // outputs
  assign o_fail_ready = ready_r;
  assign o_repair_valid = response_valid_r;
  assign o_repair = response_r;
  assign o_group = group_r;
  assign o_mem_req = (state_r == BIRA_LOAD && !mem_wait_r) || state_r == BIRA_WRITE;
  assign o_mem_write = state_r == BIRA_WRITE;
  assign o_mem_macro = state_r == BIRA_LOAD ? word_macro_r : MACRO_INDEX_W'(entry_r.macro);
  assign o_mem_wdata = repair_r;
  assign o_program_macros = pending_r;
  assign o_commit_macro = MACRO_INDEX_W'(entry_r.macro);

  // start fields the repair does not use
  logic unused_start;
  assign unused_start = ^{i_start.entry, i_start.online, i_start.desc};

`ifndef SYNTHESIS
  // one response per end entry
  logic end_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_pending_r <= 1'b0;
    end else if (end_start && !respond) begin
      end_pending_r <= 1'b1;
    end else if (respond) begin
      end_pending_r <= 1'b0;
    end
  end

  a_response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) respond |-> end_pending_r || end_start)
  else $error("mbst_bira_engine: response without an end entry");

  a_end_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_start |-> !end_pending_r)
  else $error("mbst_bira_engine: end entry before the last one was answered");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> state_r == BIRA_READY && !end_pending_r && !entry_full_r && !word_valid_r)
  else $error("mbst_bira_engine: start while a run is being processed");

  // a lookup never sees the CAM change under it
  a_lookup_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_move |-> !cam_load && !clear_macro)
  else $error("mbst_bira_engine: lookup taken while the CAM changes");

  a_skid_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !skid_valid_r)
  else $error("mbst_bira_engine: read accepted with the skid register full");

  a_cam_clear_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r |-> !cam_pending)
  else $error("mbst_bira_engine: CAM holds state for a macro not loaded");

  // register file and TCAM failures stay out of the CAM and the repair RAM
  a_uncovered_no_cam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == BIRA_READY && word_valid_r && word_uncovered_r |->
      word_take && !cam_word && state_nxt == BIRA_READY)
  else $error("mbst_bira_engine: uncovered fail word sent to the CAM");

  a_repair_ram_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_req |-> srams_r[o_mem_macro])
  else $error("mbst_bira_engine: repair RAM access for a position that is not an SRAM");

  a_commit_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> srams_r[o_commit_macro])
  else $error("mbst_bira_engine: repair committed for a position that is not an SRAM");

  a_release_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_program_release |-> (o_program_macros & ~srams_r) == '0)
  else $error("mbst_bira_engine: program request released for a position that is not an SRAM");

  a_column_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == BIRA_COLUMNS && next_column[BIT_W] |-> empty_found)
  else $error("mbst_bira_engine: more new columns than free column slots");
`endif

endmodule

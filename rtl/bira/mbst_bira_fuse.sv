module mbst_bira_fuse #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int GROUP_MACROS = mbst_pkg::GROUP_MACROS,
    parameter int NUM_ENGINES = mbst_pkg::NUM_ENGINES,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter logic [mbst_pkg::MACRO_CLASS_W-1:0] MACRO_CLASS = mbst_pkg::MACRO_CLASS_DEFAULT,
    localparam int WORDS = NUM_GROUPS * GROUP_MACROS,
    localparam int WORD_INDEX_W = $clog2(WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fuse load
    input logic i_fuse_valid,
    output logic o_fuse_ready,
    input logic [mbst_pkg::FUSE_W-1:0] i_fuse_data,
    input logic i_fuse_done,
    input logic i_boot_watchdog_expired,
    output logic o_load_done,
    output logic [7:0] o_bad_count,
    output logic o_crc_fault,

    // repair RAM accesses of the load
    output logic o_load_req,
    output logic o_load_write,
    output logic [WORD_INDEX_W-1:0] o_load_addr,
    output mbst_pkg::repair_t o_load_repair,
    input logic i_load_grant,
    input logic i_load_valid,

    // program requests
    input logic [WORDS-1:0] i_program_set,
    input logic [NUM_ENGINES-1:0] i_commit,
    input logic [NUM_ENGINES-1:0][WORD_INDEX_W-1:0] i_commit_word,
    output logic o_read_req,
    output logic [WORD_INDEX_W-1:0] o_read_addr,
    input logic i_read_grant,
    input logic i_read_valid,
    input logic i_read_ok,
    input mbst_pkg::fuse_word_t i_read_data,
    output logic o_fuse_prog_valid,
    input logic i_fuse_prog_ready,
    output logic [mbst_pkg::FUSE_W-1:0] o_fuse_prog_data
);

  import mbst_pkg::*;

  localparam int MACRO_INDEX_W = GROUP_MACROS > 1 ? $clog2(GROUP_MACROS) : 1;
  localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1;
  localparam int ROW_FIELD_W = $bits(spare_row_t) - 1;

  typedef enum logic [2:0] {
    LOAD_TAKE,
    LOAD_CHECK,
    LOAD_READ,
    LOAD_WAIT,
    LOAD_WRITE
  } load_state_e;

  typedef enum logic [2:0] {
    PROGRAM_IDLE,
    PROGRAM_READ,
    PROGRAM_WAIT,
    PROGRAM_CHECK,
    PROGRAM_HOLD
  } program_state_e;

  // row bits at or above MEM_ADDR_WIDTH, none in the default build
  function automatic logic [ROW_FIELD_W-1:0] row_high_mask();
    logic [ROW_FIELD_W-1:0] mask;
    for (int bit_index = 0; bit_index < ROW_FIELD_W; bit_index++) begin
      mask[bit_index] = bit_index >= MEM_ADDR_WIDTH;
    end
    return mask;
  endfunction

  localparam logic [ROW_FIELD_W-1:0] ROW_HIGH = row_high_mask();

  function automatic logic [WORDS-1:0] sram_positions();
    logic [WORDS-1:0] srams;
    for (int position = 0; position < WORDS; position++) begin
      srams[position] = macro_class_e'(MACRO_CLASS[2*position+:2]) == MACRO_SRAM;
    end
    return srams;
  endfunction

  localparam logic [WORDS-1:0] SRAMS = sram_positions();

  // class of a fuse word's position, SRAM past the last position
  function automatic macro_class_e word_class(input logic [MACRO_ID_W-1:0] macro);
    if (int'(macro) >= WORDS) begin
      return MACRO_SRAM;
    end
    return macro_class_e'(MACRO_CLASS[2*int'(macro)+:2]);
  endfunction

  function automatic logic rows_too_high(input spare_row_t [SPARE_ROWS-1:0] rows);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      found = found | (rows[slot].valid && |(rows[slot].row & ROW_HIGH));
    end
    return found;
  endfunction

  function automatic logic columns_too_high(input spare_column_t [SPARE_COLUMNS-1:0] columns);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < SPARE_COLUMNS; slot++) begin
      found = found | (columns[slot].valid && int'(columns[slot].bit_index) >= MEM_DATA_WIDTH);
    end
    return found;
  endfunction

  // every valid spare of the stored word in the same slot of the new one
  function automatic logic keeps_spares(input repair_t stored, input repair_t incoming);
    logic keep;
    keep = 1'b1;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      keep = keep & (!stored.rows[slot].valid || incoming.rows[slot] == stored.rows[slot]);
    end
    for (int slot = 0; slot < SPARE_COLUMNS; slot++) begin
      keep = keep & (!stored.columns[slot].valid || incoming.columns[slot] == stored.columns[slot]);
    end
    return keep;
  endfunction

  // load
  load_state_e load_state_r;
  load_state_e load_state_nxt;
  logic loading_r;
  logic ready_r;
  logic accept;
  fuse_word_t word_r;
  logic [CRC_W-1:0] word_crc;
  logic crc_ok_r;
  logic reserved_bad_r;
  logic column_bad_r;
  logic row_bad_r;
  logic macro_bad_r;
  macro_class_e check_class_r;
  logic class_bad;
  logic word_good;
  logic [WORD_INDEX_W-1:0] check_macro_r;
  repair_t check_repair_r;
  repair_t load_repair;
  logic keep_r;
  logic drop;
  fuse_reject_t reject;
  logic load_done_r;
  logic [7:0] bad_count_r;
  logic crc_fault_r;
  logic load_end;

  assign load_end = loading_r && ((i_fuse_done && !i_fuse_valid) || i_boot_watchdog_expired);
  assign accept = ready_r && i_fuse_valid;
  assign class_bad = check_class_r != MACRO_SRAM;
  assign word_good = crc_ok_r && !reserved_bad_r && !column_bad_r && !row_bad_r && !macro_bad_r
      && !class_bad;

  // one word at a time: check, read the stored word, write
  always_comb begin
    load_state_nxt = load_state_r;
    drop = 1'b0;
    reject = '0;
    case (load_state_r)
      LOAD_TAKE: begin
        if (accept) begin
          load_state_nxt = LOAD_CHECK;
        end
      end
      LOAD_CHECK: begin
        load_state_nxt = LOAD_READ;
      end
      LOAD_READ: begin
        if (!word_good) begin
          drop = 1'b1;
          reject = '{
              conflict: 1'b0,
              macro: macro_bad_r || class_bad,
              row: row_bad_r,
              column: column_bad_r,
              reserved: reserved_bad_r,
              crc: !crc_ok_r
          };
          load_state_nxt = LOAD_TAKE;
        end else if (i_load_grant) begin
          load_state_nxt = LOAD_WAIT;
        end
      end
      LOAD_WAIT: begin
        if (i_load_valid) begin
          load_state_nxt = LOAD_WRITE;
        end
      end
      LOAD_WRITE: begin
        if (i_load_grant) begin
          drop = !keep_r;
          reject.conflict = !keep_r;
          load_state_nxt = LOAD_TAKE;
        end
      end
      default: load_state_nxt = LOAD_TAKE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= LOAD_TAKE;
      loading_r <= 1'b1;
      ready_r <= 1'b0;
      load_done_r <= 1'b0;
      bad_count_r <= '0;
      crc_fault_r <= 1'b0;
    end else begin
      load_state_r <= load_state_nxt;
      if (load_end) begin
        loading_r <= 1'b0;
      end
      ready_r <= loading_r && !load_end && load_state_nxt == LOAD_TAKE;
      crc_fault_r <= drop;
      if (drop && bad_count_r != 8'hFF) begin
        bad_count_r <= bad_count_r + 1'b1;
      end
      if (!loading_r && load_state_r == LOAD_TAKE) begin
        load_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      word_r <= fuse_word_t'(i_fuse_data);
    end
  end

  // The CRC tree ends in its own flop. The field checks are registered
  // beside it, so they add nothing to the CRC path.
  mbst_bira_crc #(
      .BYTES(FUSE_PAYLOAD_W / 8)
  ) u_crc (
      .i_data(word_r[FUSE_PAYLOAD_W-1:0]),
      .o_crc (word_crc)
  );

  always_ff @(posedge i_clk) begin
    if (load_state_r == LOAD_CHECK) begin
      crc_ok_r <= word_crc == word_r.crc;
      reserved_bad_r <= |{word_r.reserved_high, word_r.reserved_low};
      column_bad_r <= columns_too_high(word_r.repair.columns);
      row_bad_r <= rows_too_high(word_r.repair.rows);
      macro_bad_r <= int'(word_r.macro) >= WORDS;
      check_class_r <= word_class(word_r.macro);
      check_macro_r <= WORD_INDEX_W'(word_r.macro);
      check_repair_r <= word_r.repair;
    end
    if (load_state_r == LOAD_WAIT && i_load_valid) begin
      keep_r <= keeps_spares(i_read_data.repair, check_repair_r);
    end
  end

  // A conflicting word clears the stored one, which keeps its macro field
  // and no spare. Reserved fields of a stored word are zero.
  assign load_repair = keep_r ? check_repair_r : '0;
  assign o_load_req = (load_state_r == LOAD_READ && word_good) || load_state_r == LOAD_WRITE;
  assign o_load_write = load_state_r == LOAD_WRITE;
  assign o_load_addr = check_macro_r;
  assign o_load_repair = load_repair;
  assign o_fuse_ready = ready_r;
  assign o_load_done = load_done_r;
  assign o_bad_count = bad_count_r;
  assign o_crc_fault = crc_fault_r;

  // program requests
  program_state_e program_state_r;
  logic [WORDS-1:0] pending_r;
  logic [WORD_INDEX_W-1:0] pick_r;
  logic [NUM_GROUPS-1:0] group_any;
  logic [GROUP_INDEX_W-1:0] pick_group;
  logic [MACRO_INDEX_W-1:0] pick_macro;
  logic [GROUP_MACROS-1:0] group_bits;
  logic [WORD_INDEX_W-1:0] pick;
  logic [WORDS-1:0] program_clear;
  logic [NUM_ENGINES-1:0] commit_r;
  logic [NUM_ENGINES-1:0][WORD_INDEX_W-1:0] commit_word_r;
  logic pick_cancel;
  logic cancelled_r;
  logic read_ok_r;
  logic prog_valid_r;
  fuse_word_t prog_data_r;

  // lowest pending macro, group first
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_any[group] = |pending_r[group*GROUP_MACROS+:GROUP_MACROS];
    end
    pick_group = '0;
    for (int group = NUM_GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        pick_group = GROUP_INDEX_W'(group);
      end
    end
    group_bits = pending_r[pick_group*GROUP_MACROS+:GROUP_MACROS];
    pick_macro = '0;
    for (int macro = GROUP_MACROS - 1; macro >= 0; macro--) begin
      if (group_bits[macro]) begin
        pick_macro = MACRO_INDEX_W'(macro);
      end
    end
    pick = WORD_INDEX_W'(pick_group) * WORD_INDEX_W'(GROUP_MACROS) + WORD_INDEX_W'(pick_macro);
  end

  // clears from the engines' commits
  always_comb begin
    program_clear = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (i_commit[engine]) begin
        program_clear[i_commit_word[engine]] = 1'b1;
      end
    end
  end

  // A newer repair of the picked macro replaces a verified one that was not
  // yet sent, and is only sent after its own verifying run. A read already
  // granted still returns its data, which is then dropped.
  // The commits follow the repair RAM grant of the same cycle, so they are
  // registered before they are compared with the picked macro. The read
  // result waits in PROGRAM_CHECK for the commits of its own cycle.
  always_comb begin
    pick_cancel = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      pick_cancel = pick_cancel | (commit_r[engine] && commit_word_r[engine] == pick_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      program_state_r <= PROGRAM_IDLE;
      pending_r <= '0;
      commit_r <= '0;
      pick_r <= '0;
      cancelled_r <= 1'b0;
      read_ok_r <= 1'b0;
      prog_valid_r <= 1'b0;
    end else begin
      pending_r <= (pending_r & ~program_clear) | (i_program_set & SRAMS);
      commit_r  <= i_commit;
      case (program_state_r)
        PROGRAM_IDLE: begin
          if (|group_any) begin
            pick_r <= pick;
            cancelled_r <= 1'b0;
            pending_r <= ((pending_r & ~program_clear) & ~(WORDS'(1) << pick))
                | (i_program_set & SRAMS);
            program_state_r <= PROGRAM_READ;
          end
        end
        PROGRAM_READ: begin
          if (i_read_grant) begin
            cancelled_r <= pick_cancel;
            program_state_r <= PROGRAM_WAIT;
          end else if (pick_cancel) begin
            program_state_r <= PROGRAM_IDLE;
          end
        end
        PROGRAM_WAIT: begin
          if (pick_cancel) begin
            cancelled_r <= 1'b1;
          end
          if (i_read_valid) begin
            read_ok_r <= i_read_ok;
            program_state_r <= PROGRAM_CHECK;
          end
        end
        PROGRAM_CHECK: begin
          if (read_ok_r && !cancelled_r && !pick_cancel) begin
            prog_valid_r <= 1'b1;
            program_state_r <= PROGRAM_HOLD;
          end else begin
            program_state_r <= PROGRAM_IDLE;
          end
        end
        PROGRAM_HOLD: begin
          if (i_fuse_prog_ready) begin
            prog_valid_r <= 1'b0;
            program_state_r <= PROGRAM_IDLE;
          end
        end
        default: program_state_r <= PROGRAM_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    commit_word_r <= i_commit_word;
    if (program_state_r == PROGRAM_WAIT && i_read_valid) begin
      prog_data_r <= i_read_data;
    end
  end

  assign o_read_req = program_state_r == PROGRAM_READ;
  assign o_read_addr = pick_r;
  assign o_fuse_prog_valid = prog_valid_r;
  assign o_fuse_prog_data = prog_data_r;

`ifndef SYNTHESIS
  a_load_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_req |-> i_load_grant)
  else $error("mbst_bira_fuse: fuse load access not granted at once");

  // no repair from a dropped word
  a_load_write_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_write |-> word_good && !columns_too_high(
      load_repair.columns
  ) && !rows_too_high(
      load_repair.rows
  ))
  else $error("mbst_bira_fuse: repair RAM written from a corrupt fuse word");

  // repair RAM words and program requests for SRAM positions only
  a_load_write_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_write |-> SRAMS[o_load_addr])
  else $error("mbst_bira_fuse: fuse word for a position that is not an SRAM stored");

  a_prog_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_prog_valid |-> SRAMS[WORD_INDEX_W'(prog_data_r.macro)])
  else $error("mbst_bira_fuse: program request for a position that is not an SRAM");

  a_conflict_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_write && !keep_r |-> load_repair == '0)
  else $error("mbst_bira_fuse: conflicting fuse word left spares in the repair RAM");

  a_drop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop == (reject != '0))
  else $error("mbst_bira_fuse: fuse word dropped without a reason, or kept with one");

  a_drop_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_state_r == LOAD_READ && !word_good |=> !o_load_req)
  else $error("mbst_bira_fuse: repair RAM accessed for a dropped fuse word");

  a_prog_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_prog_valid && !i_fuse_prog_ready |=> o_fuse_prog_valid && $stable(
      o_fuse_prog_data
  ))
  else $error("mbst_bira_fuse: program request dropped before it was taken");

  // reset withdraws a waiting request and refuses words
  a_prog_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_fuse_prog_valid && !o_fuse_ready)
  else $error("mbst_bira_fuse: program request or fuse ready in reset");
`endif

endmodule

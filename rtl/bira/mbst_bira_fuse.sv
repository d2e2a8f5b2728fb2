module mbst_bira_fuse #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int GROUP_MACROS = mbst_pkg::GROUP_MACROS,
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

    // repair RAM writes of the load
    output logic o_write_req,
    output logic [WORD_INDEX_W-1:0] o_write_addr,
    output logic [95:0] o_write_data,
    input logic i_write_grant,

    // program requests
    input logic [WORDS-1:0] i_program_set,
    input logic [WORDS-1:0] i_program_clear,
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

  typedef enum logic [2:0] {
    PROGRAM_IDLE,
    PROGRAM_READ,
    PROGRAM_WAIT,
    PROGRAM_CHECK,
    PROGRAM_HOLD
  } program_state_e;

  // load
  logic loading_r;
  logic ready_r;
  logic word_valid_r;
  fuse_word_t word_r;
  logic [31:0] word_crc;
  logic word_good;
  logic check_valid_r;
  logic check_good_r;
  logic [WORD_INDEX_W-1:0] check_macro_r;
  logic [95:0] check_data_r;
  logic load_done_r;
  logic [7:0] bad_count_r;
  logic crc_fault_r;
  logic load_end;

  assign load_end = loading_r && ((i_fuse_done && !i_fuse_valid) || i_boot_watchdog_expired);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b1;
      ready_r <= 1'b0;
      word_valid_r <= 1'b0;
      check_valid_r <= 1'b0;
      load_done_r <= 1'b0;
      bad_count_r <= '0;
      crc_fault_r <= 1'b0;
    end else begin
      crc_fault_r <= 1'b0;
      if (load_end) begin
        loading_r <= 1'b0;
      end
      ready_r <= loading_r && !load_end;
      word_valid_r <= ready_r && i_fuse_valid;
      check_valid_r <= word_valid_r;
      if (check_valid_r && !check_good_r) begin
        crc_fault_r <= 1'b1;
        if (bad_count_r != 8'hFF) begin
          bad_count_r <= bad_count_r + 1'b1;
        end
      end
      if (!loading_r && !word_valid_r && !check_valid_r) begin
        load_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ready_r && i_fuse_valid) begin
      word_r <= fuse_word_t'(i_fuse_data);
    end
  end

  // The CRC result is registered before it reaches the write request, because
  // the request feeds the repair RAM arbiter and through its grants the
  // program state, a path that cannot take the CRC tree in the same cycle.
  mbst_bira_crc #(
      .BYTES(12)
  ) u_crc (
      .i_data(word_r[95:0]),
      .o_crc (word_crc)
  );

  // Words naming a macro beyond the build are dropped like corrupt ones.
  assign word_good = word_crc == word_r.crc && int'(word_r.macro) < WORDS;

  always_ff @(posedge i_clk) begin
    if (word_valid_r) begin
      check_good_r  <= word_good;
      check_macro_r <= WORD_INDEX_W'(word_r.macro);
      check_data_r  <= word_r[95:0];
    end
  end

  // The load has the top priority on the repair RAM and runs before any
  // other requester, so every write is granted in its own cycle.
  assign o_write_req  = check_valid_r && check_good_r;
  assign o_write_addr = check_macro_r;
  assign o_write_data = check_data_r;
  assign o_fuse_ready = ready_r;
  assign o_load_done  = load_done_r;
  assign o_bad_count  = bad_count_r;
  assign o_crc_fault  = crc_fault_r;

  // program requests
  program_state_e program_state_r;
  logic [WORDS-1:0] pending_r;
  logic [WORD_INDEX_W-1:0] pick_r;
  logic [NUM_GROUPS-1:0] group_any;
  logic [GROUP_INDEX_W-1:0] pick_group;
  logic [MACRO_INDEX_W-1:0] pick_macro;
  logic [GROUP_MACROS-1:0] group_bits;
  logic [WORD_INDEX_W-1:0] pick;
  logic [WORDS-1:0] clear_r;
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

  // A newer repair of the picked macro replaces a verified one that was not
  // yet sent, and is only sent after its own verifying run. A read already
  // granted still returns its data, which is then dropped.
  // The clears come from the engines' commits, which follow the repair RAM
  // grant of the same cycle, so they are registered before the picked macro
  // is selected. The read result waits in PROGRAM_CHECK for the clear of its
  // own cycle.
  assign pick_cancel = clear_r[pick_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      program_state_r <= PROGRAM_IDLE;
      pending_r <= '0;
      clear_r <= '0;
      pick_r <= '0;
      cancelled_r <= 1'b0;
      read_ok_r <= 1'b0;
      prog_valid_r <= 1'b0;
    end else begin
      pending_r <= (pending_r & ~i_program_clear) | i_program_set;
      clear_r   <= i_program_clear;
      case (program_state_r)
        PROGRAM_IDLE: begin
          if (|group_any) begin
            pick_r <= pick;
            cancelled_r <= 1'b0;
            pending_r <= ((pending_r & ~i_program_clear) & ~(WORDS'(1) << pick)) | i_program_set;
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
    if (program_state_r == PROGRAM_WAIT && i_read_valid) begin
      prog_data_r <= i_read_data;
    end
  end

  assign o_read_req = program_state_r == PROGRAM_READ;
  assign o_read_addr = pick_r;
  assign o_fuse_prog_valid = prog_valid_r;
  assign o_fuse_prog_data = prog_data_r;

`ifndef SYNTHESIS
  a_write_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write_req |-> i_write_grant)
  else $error("mbst_bira_fuse: fuse word write not granted at once");

  a_prog_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_prog_valid && !i_fuse_prog_ready |=> o_fuse_prog_valid && $stable(
      o_fuse_prog_data
  ))
  else $error("mbst_bira_fuse: program request dropped before it was taken");
`endif

endmodule

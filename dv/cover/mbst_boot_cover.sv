module mbst_boot_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input boot_status_t o_boot_status,
  input logic o_boot_config_valid,
  input logic o_seed_write,
  input logic [SEED_ADDR_W-1:0] o_seed_write_addr,
  input logic fail,
  input logic failed_r,
  input boot_cause_e fail_cause,
  input flash_header_t header,
  input logic block_pass,
  input logic last_block,
  input logic [SEED_COUNT_W-1:0] seed_count_r,
  input logic [SEED_BLOCK_W-1:0] seed_block_r,
  input logic [8*RECORD_BYTES-1:0] unit_r,
  input logic record_pass,
  input logic dump_loaded_r
);

  // instruction rules
  localparam int RULE_ONE_PORT_SOLID = 0;
  localparam int RULE_ONE_PORT_ACTION = 1;
  localparam int RULE_ONE_PORT_MODE = 2;
  localparam int RULE_TWO_PORT_SOLID = 3;
  localparam int RULE_TWO_PORT_COUNT = 4;
  localparam int RULE_TWO_PORT_ORDER = 5;
  localparam int RULE_TWO_PORT_MODE = 6;
  localparam int RULE_TCAM_ACTION = 7;
  localparam int RULE_TCAM_PLANE = 8;
  localparam int RULE_WALK_SOLID = 9;
  localparam int RULE_WALK_ACTION = 10;
  localparam int RULE_WALK_OUTCOME = 11;
  localparam int RULES = 12;
  localparam int UCODE_SLOTS = PAYLOAD_W / INSTR_W;

  flash_record_t record;
  march_instr_t instr;
  logic [RULES-1:0] broken;
  logic ucode_record;
  logic ucode_placed;

  assign record = flash_record_t'(unit_r);
  assign ucode_record = record.kind == RECORD_MICROCODE;
  assign ucode_placed = (record.count != '0) && (32'(record.count) <= UCODE_SLOTS)
      && (32'(record.index) + 32'(record.count) <= UCODE_DEPTH);

  // rules broken by the instructions within the record's count
  always_comb begin
    broken = '0;
    instr  = '0;
    for (int slot = 0; slot < UCODE_SLOTS; slot++) begin
      if (slot < 32'(record.count)) begin
        instr = march_instr_t'(record.payload[slot*INSTR_W+:INSTR_W]);
        case (instr.element)
          ELEMENT_ONE_PORT: broken[RULE_ONE_PORT_SOLID] |= instr.solid;
          ELEMENT_TWO_PORT: begin
            broken[RULE_TWO_PORT_SOLID] |= instr.solid;
            broken[RULE_TWO_PORT_COUNT] |= instr.last_op != 3'd1;
            broken[RULE_TWO_PORT_ORDER] |= (instr.ops[0].action != ACTION_READ)
                || (instr.ops[1].action != ACTION_WRITE);
            broken[RULE_TWO_PORT_MODE] |= (instr.ops[0].mode != '0) || (instr.ops[1].mode != '0);
          end
          ELEMENT_BIT_WALK: broken[RULE_WALK_SOLID] |= instr.solid;
          default: ;
        endcase
        for (int op = 0; op < MARCH_OPS; op++) begin
          if (op <= 32'(instr.last_op)) begin
            case (instr.element)
              ELEMENT_ONE_PORT: begin
                broken[RULE_ONE_PORT_ACTION] |= instr.ops[op].action[1];
                broken[RULE_ONE_PORT_MODE] |= instr.ops[op].mode != '0;
              end
              ELEMENT_TCAM: begin
                broken[RULE_TCAM_ACTION] |= instr.ops[op].action == march_action_e'(2'd3);
                broken[RULE_TCAM_PLANE] |= !instr.ops[op].action[1] && instr.ops[op].mode[1];
              end
              ELEMENT_BIT_WALK: begin
                broken[RULE_WALK_ACTION] |= instr.ops[op].action != ACTION_SEARCH;
                broken[RULE_WALK_OUTCOME] |= instr.ops[op].mode != 2'(OUTCOME_MISS);
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  logic first_fail;

  assign first_fail = fail && !failed_r;

  // seed block errors, each with its own cause
  cp_boot_seed_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_boot_status.done && o_boot_status.cause == BOOT_CAUSE_SEED_CRC);
  cp_boot_seed_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_boot_status.done && o_boot_status.cause == BOOT_CAUSE_SEED_ORDER);
  cp_boot_seed_field :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_boot_status.done && o_boot_status.cause == BOOT_CAUSE_SEED_FIELD);

  // a failing block index that needs all eight bits
  cp_boot_seed_index_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    first_fail && fail_cause inside {BOOT_CAUSE_SEED_CRC, BOOT_CAUSE_SEED_ORDER, BOOT_CAUSE_SEED_FIELD}
        && seed_block_r >= SEED_BLOCK_W'(128));

  // header seed count past the RAM, the other header fields good
  cp_boot_seed_header_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    first_fail && fail_cause == BOOT_CAUSE_HEADER_FIELD && header.magic == FLASH_MAGIC
        && 32'(header.record_count) <= MAX_ENTRIES && 32'(header.seed_count) > SEED_DEPTH);

  // watchdog after some seed blocks passed
  cp_boot_seed_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    first_fail && fail_cause == BOOT_CAUSE_WATCHDOG && seed_block_r != '0);

  // passing images with seeds, a short last block and a full seed RAM
  cp_boot_seed_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_boot_config_valid && seed_count_r != '0);
  cp_boot_seed_short_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    block_pass && last_block && 32'(seed_count_r) % SEEDS_PER_BLOCK != 0);
  cp_boot_seed_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_boot_config_valid && 32'(seed_count_r) == SEED_DEPTH);
  cp_boot_seed_last_address :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seed_write && 32'(o_seed_write_addr) == SEED_DEPTH - 1);

  // a microcode record failing on each instruction rule, its index and count good
  logic instr_fail;

  assign instr_fail = first_fail && fail_cause == BOOT_CAUSE_RANGE && ucode_record && ucode_placed;

  cp_boot_instr_one_port_solid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_ONE_PORT_SOLID]);
  cp_boot_instr_one_port_action :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_ONE_PORT_ACTION]);
  cp_boot_instr_one_port_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_ONE_PORT_MODE]);
  cp_boot_instr_two_port_solid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_TWO_PORT_SOLID]);
  cp_boot_instr_two_port_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_TWO_PORT_COUNT]);
  cp_boot_instr_two_port_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_TWO_PORT_ORDER]);
  cp_boot_instr_two_port_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_TWO_PORT_MODE]);
  cp_boot_instr_tcam_action :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_TCAM_ACTION]);
  cp_boot_instr_tcam_plane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_TCAM_PLANE]);
  cp_boot_instr_walk_solid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_WALK_SOLID]);
  cp_boot_instr_walk_action :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_WALK_ACTION]);
  cp_boot_instr_walk_outcome :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    instr_fail && broken[RULE_WALK_OUTCOME]);

  // a full microcode record stored, and one placed a word past the store
  cp_boot_ucode_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    record_pass && ucode_record && 32'(record.count) == UCODE_SLOTS);
  cp_boot_ucode_past_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    first_fail && fail_cause == BOOT_CAUSE_RANGE && ucode_record && broken == '0
        && (record.count != '0) && 32'(record.count) <= UCODE_SLOTS
        && 32'(record.index) + 32'(record.count) == UCODE_DEPTH + 1);

  // a dump buffer record refused for each of its rules
  localparam int DUMP_ALIGN_W = $clog2(DUMP_SLOT_BYTES);

  dump_record_t dump;
  test_desc_t desc;
  logic dump_record_fail;
  logic [AXI_ADDR_W:0] dump_end;

  assign dump = dump_record_t'(record.payload);
  assign desc = test_desc_t'(record.payload);
  assign dump_record_fail = first_fail && fail_cause == BOOT_CAUSE_RANGE && record.kind == RECORD_DUMP_BUFFER;
  assign dump_end = {1'b0, dump.base} + {1'b0, dump.size};

  cp_boot_dump_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_record_fail && (dump.base[DUMP_ALIGN_W-1:0] != '0 || dump.size[DUMP_ALIGN_W-1:0] != '0));
  cp_boot_dump_past_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_record_fail && dump_end > {1'b1, AXI_ADDR_W'(0)});
  cp_boot_dump_limit_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_record_fail && dump.limit > 32'(DUMP_LIMIT_MAX));
  cp_boot_dump_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_record_fail && dump.reserved != '0);
  cp_boot_dump_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_record_fail && dump_loaded_r);

  // a passing image with a dump buffer record
  cp_boot_dump_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_boot_config_valid && dump_loaded_r);

  // the dump flag of a test record refused, without retry and on a kind other than LBIST
  logic dump_flag_fail;

  assign dump_flag_fail = first_fail && fail_cause == BOOT_CAUSE_RANGE && record.kind == RECORD_TEST
      && desc.common.dump;

  cp_boot_dump_flag_no_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_flag_fail && desc.common.kind == KIND_LBIST && !desc.common.retry);
  cp_boot_dump_flag_kind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_flag_fail && desc.common.kind != KIND_LBIST);

endmodule

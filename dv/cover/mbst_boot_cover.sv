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
  input logic [SEED_BLOCK_W-1:0] seed_block_r
);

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

endmodule

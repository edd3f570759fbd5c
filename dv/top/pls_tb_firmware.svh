// REGISTER ACCESS
initial begin
  axil_awvalid = 1'b0;
  axil_wvalid = 1'b0;
  axil_bready = 1'b0;
  axil_arvalid = 1'b0;
  axil_rready = 1'b0;
  axil_awaddr = '0;
  axil_wdata = '0;
  axil_wstrb = 4'hF;
  axil_araddr = '0;
  job_valid = 1'b0;
end

// Handshakes are sampled at the falling edge, where every signal is settled, and
// acted on at the next rising edge. This keeps the tasks independent of how a
// simulator orders a resumed task against the design's own processes.
task automatic axil_write(input bit [`PLS_AXIL_ADDR_W-1:0] address, input bit [31:0] value);
  bit address_done;
  bit data_done;
  bit address_now;
  bit data_now;
  bit response_now;
  bit [1:0] response;
  int waited;
  @(posedge clk);
  axil_awvalid <= 1'b1;
  axil_awaddr <= address;
  axil_wvalid <= 1'b1;
  axil_wdata <= value;
  axil_wstrb <= 4'hF;
  axil_bready <= $urandom_range(99, 0) < axil_ready_pct;
  address_done = 0;
  data_done = 0;
  waited = 0;
  while (!(address_done && data_done)) begin
    @(negedge clk);
    address_now = axil_awvalid && axil_awready;
    data_now = axil_wvalid && axil_wready;
    @(posedge clk);
    if (address_now) begin
      address_done = 1;
      axil_awvalid <= 1'b0;
    end
    if (data_now) begin
      data_done = 1;
      axil_wvalid <= 1'b0;
    end
    if (++waited > 1000) begin
      error($sformatf("register write 0x%03h not accepted", address));
      axil_awvalid <= 1'b0;
      axil_wvalid <= 1'b0;
      axil_bready <= 1'b0;
      return;
    end
  end
  do begin
    @(negedge clk);
    response_now = axil_bvalid && axil_bready;
    response = axil_bresp;
    @(posedge clk);
    axil_bready <= $urandom_range(99, 0) < axil_ready_pct;
    if (++waited > 2000) begin
      error($sformatf("no write response for 0x%03h", address));
      axil_bready <= 1'b0;
      return;
    end
  end while (!response_now);
  axil_bready <= 1'b0;
  if (response != 2'b00) error($sformatf("write 0x%03h response %0d", address, response));
endtask

task automatic axil_read(input bit [`PLS_AXIL_ADDR_W-1:0] address, output bit [31:0] value);
  bit address_now;
  bit data_now;
  bit [1:0] response;
  int waited;
  @(posedge clk);
  axil_arvalid <= 1'b1;
  axil_araddr <= address;
  axil_rready <= $urandom_range(99, 0) < axil_ready_pct;
  waited = 0;
  value = '0;
  do begin
    @(negedge clk);
    address_now = axil_arvalid && axil_arready;
    @(posedge clk);
    if (++waited > 1000) begin
      error($sformatf("register read 0x%03h not accepted", address));
      axil_arvalid <= 1'b0;
      axil_rready <= 1'b0;
      return;
    end
  end while (!address_now);
  axil_arvalid <= 1'b0;
  do begin
    @(negedge clk);
    data_now = axil_rvalid && axil_rready;
    value = axil_rdata;
    response = axil_rresp;
    @(posedge clk);
    axil_rready <= $urandom_range(99, 0) < axil_ready_pct;
    if (++waited > 2000) begin
      error($sformatf("no read data for 0x%03h", address));
      axil_rready <= 1'b0;
      return;
    end
  end while (!data_now);
  axil_rready <= 1'b0;
  if (response != 2'b00) error($sformatf("read 0x%03h response %0d", address, response));
endtask

// CONFIGURATION
bit configured_once;
bit [31:0] format_mask;  // NS_FORMAT that configure writes, from +fmt

// The ladder ends after the first step: no retry walk, soft read or rebuild.
task automatic configure();
  bit [31:0] value;
  bit [31:0] capability;
  axil_read(`PLS_REG_ID, value);
  if (value != `PLS_ID_VALUE) error($sformatf("ID register reads 0x%08h", value));
  if (!configured_once) begin
    axil_read(`PLS_REG_DECODE, value);
    if (value != PLS_DECODE_RESET) error($sformatf("DECODE resets to 0x%08h", value));
    axil_read(`PLS_REG_RETRY, value);
    if (value != PLS_RETRY_RESET) error($sformatf("RETRY resets to 0x%08h", value));
    axil_read(`PLS_REG_SYN_CEILING, value);
    if (value != PLS_SYN_CEILING_RESET) error($sformatf("SYN_CEILING resets to 0x%08h", value));
    axil_read(`PLS_REG_ERASED_THRESHOLD, value);
    if (value != PLS_ERASED_THRESHOLD_RESET)
      error($sformatf("ERASED_THRESHOLD resets to 0x%08h", value));
    axil_read(`PLS_REG_READ_TIMEOUT, value);
    if (value != PLS_READ_TIMEOUT_RESET) error($sformatf("READ_TIMEOUT resets to 0x%08h", value));
    for (int table_index = 0; table_index < 4; table_index++) begin
      for (int bin = 0; bin < 8; bin++) begin
        axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * table_index + bin)), value);
        if ((value & PLS_LLR_VALUE_MASK) != 32'(PLS_LLR_RESET[bin]))
          error($sformatf("LLR table %0d bin %0d resets to 0x%0h", table_index, bin, value));
      end
    end
    axil_read(`PLS_REG_CAPABILITY, capability);
    if ((capability & PLS_CAPABILITY_Z_MASK) >> PLS_CAPABILITY_Z_SHIFT != Z ||
        (capability & PLS_CAPABILITY_NUM_CORES_MASK) >> PLS_CAPABILITY_NUM_CORES_SHIFT != NUM_CORES)
      error($sformatf("CAPABILITY reads 0x%08h with Z %0d and %0d cores", capability, Z, NUM_CORES));
    // FORMAT_2K is checked by the format tests alone, so that the others run on a build that
    // still lacks it
    if ((capability | PLS_CAPABILITY_FORMAT_2K_MASK) != capability_expected())
      error($sformatf("CAPABILITY reads 0x%08h, the build gives 0x%08h", capability,
                      capability_expected()));
    axil_read(`PLS_REG_SOFT_QLC, value);
    if (value != PLS_SOFT_QLC_RESET) error($sformatf("SOFT_QLC resets to 0x%08h", value));
    // soft and rebuild enables reset to set where the build has them
    axil_read(`PLS_REG_CONTROL, value);
    if (value != (PLS_CONTROL_CRC_INSERT_MASK | ((capability & PLS_CAPABILITY_SOFT_MASK) << 1) |
                  ((capability & PLS_CAPABILITY_REBUILD_MASK) << 1)))
      error($sformatf("CONTROL resets to 0x%08h, CAPABILITY 0x%08h", value, capability));
    check_bf_reset_values(capability);
    configured_once = 1;
  end
  cfg_retry_limit = 0;
  axil_write(`PLS_REG_DECODE, (cfg_max_iter << PLS_DECODE_MAX_ITER_SHIFT) |
                                  (cfg_stall_iters << PLS_DECODE_STALL_ITERS_SHIFT) |
                                  (cfg_offset << PLS_DECODE_OFFSET_SHIFT));
  axil_write(`PLS_REG_SYN_CEILING, cfg_syn_ceiling);
  axil_write(`PLS_REG_ERASED_THRESHOLD, cfg_erased_threshold);
  axil_write(`PLS_REG_RETRY, (cfg_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                 (cfg_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
  axil_write(`PLS_REG_SOFT_QLC, cfg_soft_delta_qlc & PLS_SOFT_QLC_DELTA_MASK);
  axil_write(`PLS_REG_READ_TIMEOUT, cfg_read_timeout);
  for (int table_index = 0; table_index < 4; table_index++) begin
    for (int bin = 0; bin < 8; bin++) begin
      axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * table_index + bin)),
                 cfg_llr[table_index][bin] & 32'h1F);
    end
  end
  write_bf_config();
  axil_write(`PLS_REG_CONTROL, 32'd1 << `PLS_CTRL_ENABLE);
  cfg_soft_en = 0;
  cfg_rebuild_en = 0;
  mirror_config();
  // a test run in 2 KiB or mixed namespaces sets NS_FORMAT again after every reset
  if (format_mask != '0) set_ns_format(format_mask);
endtask

// Every field of CAPABILITY from the build: bits SOFT_QLC and FORMAT_2K are set in every build.
function automatic bit [31:0] capability_expected();
  bit [31:0] value;
  value = PLS_CAPABILITY_SOFT_QLC_MASK | PLS_CAPABILITY_FORMAT_2K_MASK | (32'(BF_ENGINES) << PLS_CAPABILITY_BF_ENGINES_SHIFT) |
      (32'(Z) << PLS_CAPABILITY_Z_SHIFT) | (32'(NUM_CORES) << PLS_CAPABILITY_NUM_CORES_SHIFT);
`ifndef PLS_NO_SOFT
  value |= PLS_CAPABILITY_SOFT_MASK;
`endif
`ifndef PLS_NO_REBUILD
  value |= PLS_CAPABILITY_REBUILD_MASK;
`endif
  return value;
endfunction

// SOFT_QLC at its reset value, which the specification and the model's default both give
task automatic check_soft_qlc_reset(input string what);
  bit [31:0] value;
  axil_read(`PLS_REG_SOFT_QLC, value);
  if (value != PLS_SOFT_QLC_RESET)
    error($sformatf("%s: SOFT_QLC reads 0x%08h, reset value 0x%08h", what, value,
                    PLS_SOFT_QLC_RESET));
  if (value != 32'(pls_model_default(PLS_CFG_SOFT_DELTA_QLC)))
    error($sformatf("%s: SOFT_QLC reads 0x%08h, the model's SOFT_DELTA_QLC default is %0d", what,
                    value, pls_model_default(PLS_CFG_SOFT_DELTA_QLC)));
endtask

// SOFT STEPS
// SOFT_DELTA goes with RETRY_LIMIT in RETRY, SOFT_DELTA_QLC alone in SOFT_QLC. Each is read back.
task automatic set_soft_delta(input int value);
  bit [31:0] seen;
  bit [31:0] want;
  cfg_soft_delta = value;
  want = (cfg_retry_limit << PLS_RETRY_LIMIT_SHIFT) | (cfg_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT);
  axil_write(`PLS_REG_RETRY, want);
  axil_read(`PLS_REG_RETRY, seen);
  if (seen != want) error($sformatf("RETRY reads 0x%08h, written 0x%08h", seen, want));
  mirror_config();
endtask

task automatic set_soft_delta_qlc(input int value);
  bit [31:0] seen;
  cfg_soft_delta_qlc = value;
  axil_write(`PLS_REG_SOFT_QLC, 32'(value));
  axil_read(`PLS_REG_SOFT_QLC, seen);
  if (seen != (32'(value) & PLS_SOFT_QLC_DELTA_MASK))
    error($sformatf("SOFT_QLC reads 0x%08h, written 0x%08h", seen, value));
  mirror_config();
endtask

// BIT-FLIPPING REGISTERS
task automatic check_bf_reset_values(input bit [31:0] capability);
  bit [31:0] value;
  if ((capability & PLS_CAPABILITY_BF_ENGINES_MASK) >> PLS_CAPABILITY_BF_ENGINES_SHIFT != BF_ENGINES)
    error($sformatf("CAPABILITY reads 0x%08h, BF_ENGINES is %0d", capability, BF_ENGINES));
  axil_read(`PLS_REG_BF_CONFIG, value);
  if (value != PLS_BF_CONFIG_RESET) error($sformatf("BF_CONFIG resets to 0x%08h", value));
  if (value != ((pls_bf_default(PLS_BF_CFG_ENABLE) & 1) |
                (pls_bf_default(PLS_BF_CFG_MAX_ITER) << PLS_BF_CONFIG_MAX_ITER_SHIFT) |
                (pls_bf_default(PLS_BF_CFG_WEIGHT_LIMIT) << PLS_BF_CONFIG_WEIGHT_LIMIT_SHIFT)))
    error($sformatf("BF_CONFIG resets to 0x%08h, not the model's defaults", value));
  for (int w = 0; w < 3; w++) begin
    axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_BF_THRESHOLD_W4 + 4 * w), value);
    if (value != PLS_BF_THRESHOLD_RESET[w] || value != pls_bf_default(PLS_BF_CFG_THRESHOLD_W4 + w))
      error($sformatf("BF threshold row %0d resets to 0x%08h", w, value));
  end
  axil_read(`PLS_REG_BF_DECODES, value);
  if (value != 0) error($sformatf("BF_DECODES resets to %0d", value));
  axil_read(`PLS_REG_BF_FALLBACKS, value);
  if (value != 0) error($sformatf("BF_FALLBACKS resets to %0d", value));
endtask

task automatic write_bf_config();
  axil_write(`PLS_REG_BF_CONFIG, (int'(cfg_bf_enable) & PLS_BF_CONFIG_ENABLE_MASK) |
                                     ((cfg_bf_max_iter << PLS_BF_CONFIG_MAX_ITER_SHIFT) &
                                      PLS_BF_CONFIG_MAX_ITER_MASK) |
                                     (cfg_bf_weight_limit << PLS_BF_CONFIG_WEIGHT_LIMIT_SHIFT));
  for (int w = 0; w < 3; w++)
    axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_BF_THRESHOLD_W4 + 4 * w), cfg_bf_threshold[w] & PLS_BF_THRESHOLD_MASK);
endtask

task automatic set_bf_config(input bit enable, input int weight_limit, input int max_iter);
  cfg_bf_enable = enable;
  cfg_bf_weight_limit = weight_limit;
  cfg_bf_max_iter = max_iter;
  write_bf_config();
  mirror_config();
endtask

task automatic set_bf_thresholds(input int w4, input int w3, input int w2);
  cfg_bf_threshold[0] = w4;
  cfg_bf_threshold[1] = w3;
  cfg_bf_threshold[2] = w2;
  write_bf_config();
  mirror_config();
endtask

// BF_DECODES and BF_FALLBACKS against the engine handshakes and fallbacks seen since the last
// clearing write, with no job active. With `clear` both are then cleared by a write of any value.
task automatic check_bf_counters(input string what, input bit clear);
  bit [31:0] decodes;
  bit [31:0] fallbacks;
  int want_decodes;
  int want_fallbacks;
  axil_read(`PLS_REG_BF_DECODES, decodes);
  axil_read(`PLS_REG_BF_FALLBACKS, fallbacks);
  // the dispatcher's counts against the engines, then the registers against the counts from
  // the clearing write's cycle on
  if (bf_decode_counted.size() != bf_request_cycles.size() ||
      bf_fallback_counted.size() != bf_fallback_cycles.size())
    error($sformatf("%s: the dispatcher counted %0d decodes and %0d fallbacks, %0d and %0d seen",
                    what, bf_decode_counted.size(), bf_fallback_counted.size(),
                    bf_request_cycles.size(), bf_fallback_cycles.size()));
  // a decode is counted in the cycle after the engine takes it
  foreach (bf_decode_counted[index])
    if (index < bf_request_cycles.size() &&
        bf_decode_counted[index] != bf_request_cycles[index] + 1)
      error($sformatf("%s: decode %0d counted in cycle %0d, taken by an engine in cycle %0d", what,
                      index, bf_decode_counted[index], bf_request_cycles[index]));
  want_decodes = bf_events_since(bf_decode_counted, bf_decodes_cleared_at);
  want_fallbacks = bf_events_since(bf_fallback_counted, bf_fallbacks_cleared_at);
  $display("INFO %s: BF_DECODES %0d, BF_FALLBACKS %0d; seen %0d engine requests, %0d fallbacks",
           what, decodes, fallbacks, want_decodes, want_fallbacks);
  if (decodes != want_decodes)
    error($sformatf("%s: BF_DECODES reads %0d, %0d engine requests seen", what, decodes,
                    want_decodes));
  if (fallbacks != want_fallbacks)
    error($sformatf("%s: BF_FALLBACKS reads %0d, %0d fallbacks seen", what, fallbacks,
                    want_fallbacks));
  if (clear) begin
    axil_write(`PLS_REG_BF_DECODES, $urandom());
    axil_write(`PLS_REG_BF_FALLBACKS, $urandom());
  end
endtask

task automatic set_syn_ceiling(input int value);
  cfg_syn_ceiling = value;
  axil_write(`PLS_REG_SYN_CEILING, value);
  mirror_config();
endtask

task automatic set_read_timeout(input int value);
  cfg_read_timeout = value;
  axil_write(`PLS_REG_READ_TIMEOUT, value);
endtask

// CELL MODES
// The mirror follows the register port when mirror_at_port is set, so the tasks update it only
// otherwise. The retry staging registers must see each write exactly once.
task automatic firmware_write(input bit [`PLS_AXIL_ADDR_W-1:0] address, input bit [31:0] value);
  axil_write(address, value);
  if (!mirror_at_port) mirror_register_write(address, value);
endtask

task automatic set_class_mode(input bit [3:0] mask);
  bit [31:0] value;
  firmware_write(`PLS_REG_CLASS_MODE, 32'(mask));
  axil_read(`PLS_REG_CLASS_MODE, value);
  if (value != 32'(mask)) error($sformatf("CLASS_MODE reads 0x%08h, written 0x%0h", value, mask));
endtask

function automatic bit [`PLS_AXIL_ADDR_W-1:0] retry_address(input int block_class, input int entry,
                                                          input bit extension);
  return (extension ? `PLS_REG_RETRY_EXT_BASE : `PLS_REG_RETRY_BASE) +
      `PLS_AXIL_ADDR_W'(8 * (`PLS_ENTRIES * block_class + entry));
endfunction

// Extension word 0, extension word 1, word 0 and then word 1, which stores the whole entry
task automatic write_retry_entry_qlc(input int block_class, input int entry,
                                     input bit [119:0] offsets, input int retry_class);
  bit [`PLS_AXIL_ADDR_W-1:0] address;
  bit [`PLS_AXIL_ADDR_W-1:0] extension;
  address = retry_address(block_class, entry, 0);
  extension = retry_address(block_class, entry, 1);
  firmware_write(extension, offsets[87:56]);
  firmware_write(extension + `PLS_AXIL_ADDR_W'(4), offsets[119:88]);
  firmware_write(address, offsets[31:0]);
  firmware_write(address + `PLS_AXIL_ADDR_W'(4), {6'd0, 2'(retry_class), offsets[55:32]});
endtask

// The extension words alone, which fill the staging and store nothing
task automatic write_retry_ext(input int block_class, input int entry,
                               input bit [63:0] levels_8_to_15);
  bit [`PLS_AXIL_ADDR_W-1:0] extension;
  extension = retry_address(block_class, entry, 1);
  firmware_write(extension, levels_8_to_15[31:0]);
  firmware_write(extension + `PLS_AXIL_ADDR_W'(4), levels_8_to_15[63:32]);
endtask

task automatic read_retry_entry_full(input int block_class, input int entry,
                                     output bit [119:0] offsets, output int retry_class);
  bit [31:0] words[4];
  axil_read(retry_address(block_class, entry, 0), words[0]);
  axil_read(retry_address(block_class, entry, 0) + `PLS_AXIL_ADDR_W'(4), words[1]);
  axil_read(retry_address(block_class, entry, 1), words[2]);
  axil_read(retry_address(block_class, entry, 1) + `PLS_AXIL_ADDR_W'(4), words[3]);
  if (words[1][31:26] != '0)
    error($sformatf("retry class %0d entry %0d word 1 reads 0x%08h, bits 31:26 set", block_class,
                    entry, words[1]));
  offsets = {words[3], words[2], words[1][23:0], words[0]};
  retry_class = int'(words[1][25:24]);
endtask

// STICKY[die] for mode 0, STICKY_QLC[die] for mode 1, in the block, the mirror and the model
task automatic set_sticky_mode(input int die, input int mode, input int entry);
  axil_write((mode != 0 ? `PLS_REG_STICKY_QLC_BASE : `PLS_REG_STICKY_BASE) +
                 `PLS_AXIL_ADDR_W'(4 * die), 32'(entry));
  if (mode != 0) cfg_sticky_qlc[die] = entry;
  else cfg_sticky[die] = entry;
  void'(pls_cfg_set_sticky_mode(die, mode, entry));
endtask

// The model's QLC retry table, designed for its end-of-life setting, into one class, read back
task automatic program_qlc_table(input int block_class);
  bit [119:0] offsets[32];
  int retry_class[32];
  for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
    retry_class[entry] = pls_model_qlc_retry_offsets(entry, offsets[entry]);
    write_retry_entry_qlc(block_class, entry, offsets[entry], retry_class[entry]);
  end
  for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
    bit [119:0] stored;
    int stored_class;
    read_retry_entry_full(block_class, entry, stored, stored_class);
    if (stored != offsets[entry] || stored_class != retry_class[entry])
      error($sformatf("QLC retry class %0d entry %0d reads 0x%030h class %0d, written 0x%030h class %0d",
                      block_class, entry, stored, stored_class, offsets[entry], retry_class[entry]));
    if (cfg_retry_offsets[block_class][entry] != offsets[entry])
      error($sformatf("mirror of QLC retry class %0d entry %0d holds 0x%030h", block_class, entry,
                      cfg_retry_offsets[block_class][entry]));
  end
endtask

// CODEWORD FORMATS
// NS_FORMAT written and read back. The port monitor records the write with its handshake.
task automatic set_ns_format(input bit [31:0] mask);
  bit [31:0] value;
  axil_write(`PLS_REG_NS_FORMAT, mask);
  axil_read(`PLS_REG_NS_FORMAT, value);
  if (value != mask) error($sformatf("NS_FORMAT reads 0x%08h, written 0x%08h", value, mask));
endtask

task automatic read_status(output int active_jobs, output bit [3:0] class_active);
  bit [31:0] value;
  axil_read(`PLS_REG_STATUS, value);
  active_jobs = int'((value & PLS_STATUS_ACTIVE_JOBS_MASK) >> PLS_STATUS_ACTIVE_JOBS_SHIFT);
  class_active = value[`PLS_STATUS_CLASS_ACTIVE_LSB+:4];
endtask

// A block of the model's channel programmed as QLC, with a retention shift
function automatic void nand_qlc_block(input int die, input int block, input int shift);
  void'(pls_nand_set_mode(die, block, 1));
  void'(pls_nand_set_retention(die, block, shift));
endfunction

task automatic read_active_jobs(output int count);
  bit [31:0] value;
  axil_read(`PLS_REG_STATUS, value);
  count = int'((value & PLS_STATUS_ACTIVE_JOBS_MASK) >> PLS_STATUS_ACTIVE_JOBS_SHIFT);
endtask

// PAGES
localparam int PAGE_CLEAN = 0;
localparam int PAGE_BER = 1;
localparam int PAGE_ERASED = 2;  // all ones with `count` zeros
localparam int PAGE_NO_CRC = 3;
localparam int PAGE_FLIPS = 4;  // `count` flipped bits in columns first..last

int next_block;
int submit_classes[$];  // block classes of the jobs that submit_on queues, class 0 when empty

function automatic int make_page(input int die, input int block, input int page, input int cw,
                                 input int kind, input real ber, input int count,
                                 input int first, input int last);
  return make_page_fmt(die, block, page, cw, kind, ber, count, first, last, 0);
endfunction

function automatic int make_page_fmt(input int die, input int block, input int page, input int cw,
                                     input int kind, input real ber, input int count,
                                     input int first, input int last, input int fmt);
  int handle;
  longint key;
  handle = cw_alloc_fmt(fmt);
  if (handle < 0) begin
    error("model codeword pool empty");
    return -1;
  end
  case (kind)
    PAGE_CLEAN: void'(pls_cw_random(handle, 1));
    PAGE_BER: begin
      void'(pls_cw_random(handle, 1));
      void'(pls_cw_flip_ber(handle, ber));
    end
    PAGE_ERASED: begin
      void'(pls_cw_all_ones(handle));
      for (int index = 0; index < count; index++) begin
        int col;
        int bit_index;
        do begin
          col = $urandom_range(fmt_cols(fmt) - 1, 0);
          bit_index = $urandom_range(z - 1, 0);
        end while (pls_cw_get_bit(handle, col, bit_index) == 0);
        void'(pls_cw_flip_bit(handle, col, bit_index));
      end
    end
    PAGE_NO_CRC: void'(pls_cw_random(handle, 0));
    default: begin
      void'(pls_cw_random(handle, 1));
      void'(pls_cw_flip_n(handle, count, first, last));
    end
  endcase
  key = location_key(die, block, page, cw);
  if (page_handle.exists(key)) pls_cw_free(page_handle[key]);
  page_handle[key] = handle;
  page_fmt[key] = fmt;
  if (use_nand) void'(nand_program(die, block, page, cw, handle));
  return handle;
endfunction

// JOBS
task automatic wait_free_tag(output int tag);
  int start;
  int candidates[$];
  forever begin
    candidates.delete();
    for (int index = 0; index < `PLS_TAGS; index++) if (!tag_in_use[index]) candidates.push_back(index);
    if (candidates.size() > 0) break;
    @(posedge clk);
  end
  tag = candidates[$urandom_range(candidates.size() - 1, 0)];
endtask

// The namespace of the next job: one of submit_namespaces, or 0
function automatic int pick_submit_ns();
  if (submit_namespaces.size() == 0) return 0;
  return submit_namespaces[$urandom_range(submit_namespaces.size() - 1, 0)];
endfunction

// Queue one job on a stored page with its expected completion from the model.
task automatic submit_on(input int tag, input int die, input int block, input int page,
                         input int cw, input int fault, input int delay, input bit keep_page);
  longint key;
  int ns;
  key = location_key(die, block, page, cw);
  // a job on a stored page takes a namespace of the page's format
  ns = pick_submit_ns();
  if (page_fmt.exists(key) && int'(cfg_ns_format[ns]) != page_fmt[key]) begin
    ns = ns_of_format(page_fmt[key]);
    if (ns < 0) begin
      error($sformatf("no namespace of format %s for the page at die %0d block %0d",
                      fmt_name(page_fmt[key]), die, block));
      ns = 0;
    end
  end
  submit_on_ns(tag, ns, die, block, page, cw, fault, delay, keep_page);
endtask

// The same in a given namespace, whose format NS_FORMAT as last written gives
task automatic submit_on_ns(input int tag, input int ns, input int die, input int block,
                            input int page, input int cw, input int fault, input int delay,
                            input bit keep_page);
  job_t job;
  longint key;
  int fmt;
  key = location_key(die, block, page, cw);
  fmt = int'(cfg_ns_format[ns]);
  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'(die);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = `PLS_CW_W'(cw);
  job.block_class = (submit_classes.size() > 0) ?
      `PLS_CLASS_W'(submit_classes[$urandom_range(submit_classes.size() - 1, 0)]) : '0;
  job.ns = `PLS_NS_W'(ns);
  job.duplicate = 0;
  if (use_nand)
    job.expected = expect_policy_fmt(tag, die, block, page, cw, int'(job.block_class),
                                     int'(cfg_class_mode[job.block_class]), fmt);
  else job.expected = expect_hard_step_fmt(page_handle[key], die, fmt);
  job.expected.ns = ns;
  // a late or repeated packet reads the page after the job ends
  job.expected.location = key;
  job.expected.page_key = (keep_page || fault == FAULT_LATE || fault == FAULT_SLOW ||
                           fault == FAULT_DUPLICATE || fault == FAULT_SENSE_LATE) ? -1 : key;
  if (fault == FAULT_LOST || fault == FAULT_LATE || fault == FAULT_SHORT ||
      fault == FAULT_LONG || fault == FAULT_SENSE || fault == FAULT_SENSE_LATE ||
      fault == FAULT_OTHER_LENGTH) begin
    if (job.expected.owned && job.expected.data_handle >= 0) pls_cw_free(job.expected.data_handle);
    job.expected.status = PLS_STATUS_READ_ERROR;
    job.expected.check_bf = 0;
    job.expected.data_handle = -1;
    job.expected.bypass = 0;
    job.expected.check_details = 0;
    job.expected.owned = 0;
  end
  if (fault != FAULT_NONE) begin
    fault_plan[tag] = fault;
    fault_delay[tag] = delay;
  end
  tag_in_use[tag] = 1;
  job_queue.push_back(job);
endtask

// A new page of the given kind at a fresh location, and a job on it.
task automatic submit_new(input int kind, input real ber, input int count, input int first,
                          input int last, input int fault, output int tag);
  int die;
  int block;
  int page;
  int cw;
  int ns;
  int fmt;
  wait_free_tag(tag);
  ns = pick_submit_ns();
  fmt = int'(cfg_ns_format[ns]);
  die = $urandom_range(`PLS_DIES - 1, 0);
  block = next_block++;
  page = $urandom_range(4095, 0);
  // a 16 KiB page holds four codewords of 4 KiB or eight of 2 KiB
  cw = $urandom_range((fmt != 0) ? 7 : 3, 0);
  void'(make_page_fmt(die, block, page, cw, kind, ber, count, first, last, fmt));
  submit_on_ns(tag, ns, die, block, page, cw, fault, 0, 0);
endtask

task automatic submit_duplicate(input int tag);
  job_t job;
  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'($urandom_range(`PLS_DIES - 1, 0));
  job.block = `PLS_BLOCK_W'(next_block++);
  job.page = 0;
  job.cw = 0;
  job.block_class = 0;
  job.ns = `PLS_NS_W'(pick_submit_ns());
  job.duplicate = 1;
  job_queue.push_back(job);
endtask

task automatic wait_idle(input int limit, output bit idle);
  int waited;
  waited = 0;
  idle = 0;
  while (waited < limit) begin
    if (job_queue.size() == 0 && !job_valid && expected.size() == 0) begin
      idle = 1;
      return;
    end
    @(posedge clk);
    waited++;
  end
  error($sformatf("%0d jobs still active after %0d cycles", expected.size(), limit));
  foreach (expected[tag]) $display("  tag %0d die %0d expected %s", tag, expected[tag].die,
                                   status_name(expected[tag].status));
endtask

task automatic wait_cycles(input int count);
  repeat (count) @(posedge clk);
endtask

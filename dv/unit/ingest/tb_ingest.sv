`include "pls_defs.vh"

module tb_ingest #(
    parameter int Z = 256
);

  `include "pls_model_dpi.svh"
  `include "pls_code_table.vh"

  localparam int Cols = `PLS_COLS;  // the longer format
  localparam int Cols2k = `PLS_COLS_2K;
  localparam int InfoCols4k = `PLS_INFO_COLS;
  localparam int InfoCols2k = `PLS_INFO_COLS_2K;
  localparam int ResultLatency = 8;  // last beat to result, the architecture's Budgets
  localparam int MaxBeats = 170;
  localparam int TimeoutCycles = 400000;
  localparam int QuietCycles = 200;  // idle cycles after a one-cycle reset
  localparam int BlockCycles = 307;  // cycles per codeword at 6 GB/s, the architecture's Budgets
  localparam int BlockCycles2k = 153;  // the same for 2 KiB codewords

  localparam int KindGood = 0;
  localparam int KindShort = 1;
  localparam int KindLong = 2;
  localparam int KindOther = 3;  // the length of the other format

  localparam int Senses = 7;
  localparam int Sets = 2;
  localparam int BankCols = `PLS_BANK_COLS;
  localparam int ReadLatency = 2;  // core channel read, request to bins

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                         s_sense_tvalid;
  logic                         s_sense_tready;
  logic [                Z-1:0] s_sense_tdata;
  logic                         s_sense_tlast;
  logic [`PLS_SENSE_USER_W-1:0] s_sense_tuser;
  logic                         hdr_valid;
  logic [       `PLS_RID_W-1:0] hdr_rid;
  logic [     `PLS_SENSE_W-1:0] hdr_sense;
  logic                         hdr_resp_valid;
  logic [                  1:0] hdr_resp_action;
  logic [      `PLS_SLOT_W-1:0] hdr_resp_slot;
  logic                         hdr_resp_soft;
  logic                         hdr_resp_set;
  logic                         hdr_resp_fmt;
  logic                         m_res_valid;
  logic                         m_res_ready;
  logic [       `PLS_RID_W-1:0] m_res_rid;
  logic [     `PLS_SENSE_W-1:0] m_res_sense;
  logic                         m_res_good;
  logic [      `PLS_SLOT_W-1:0] m_res_slot;
  logic [    `PLS_WEIGHT_W-1:0] m_res_weight;
  logic [     `PLS_COUNT_W-1:0] m_res_zeros;
  logic                         m_res_crc_ok;
  logic                         buf_wr_en;
  logic [      `PLS_SLOT_W-1:0] buf_wr_slot;
  logic [       `PLS_COL_W-1:0] buf_wr_col;
  logic [                Z-1:0] buf_wr_data;
  logic                         plane_wr_en;
  logic                         plane_wr_set;
  logic [     `PLS_SENSE_W-1:0] plane_wr_sense;
  logic [       `PLS_COL_W-1:0] plane_wr_col;
  logic [                Z-1:0] plane_wr_data;
  logic                         err_stray;

  pls_ingest #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_sense_tvalid(s_sense_tvalid),
      .s_sense_tready(s_sense_tready),
      .s_sense_tdata(s_sense_tdata),
      .s_sense_tlast(s_sense_tlast),
      .s_sense_tuser(s_sense_tuser),
      .hdr_valid(hdr_valid),
      .hdr_rid(hdr_rid),
      .hdr_sense(hdr_sense),
      .hdr_resp_valid(hdr_resp_valid),
      .hdr_resp_action(hdr_resp_action),
      .hdr_resp_slot(hdr_resp_slot),
      .hdr_resp_soft(hdr_resp_soft),
      .hdr_resp_set(hdr_resp_set),
      .hdr_resp_fmt(hdr_resp_fmt),
      .m_res_valid(m_res_valid),
      .m_res_ready(m_res_ready),
      .m_res_rid(m_res_rid),
      .m_res_sense(m_res_sense),
      .m_res_good(m_res_good),
      .m_res_slot(m_res_slot),
      .m_res_weight(m_res_weight),
      .m_res_zeros(m_res_zeros),
      .m_res_crc_ok(m_res_crc_ok),
      .buf_wr_en(buf_wr_en),
      .buf_wr_slot(buf_wr_slot),
      .buf_wr_col(buf_wr_col),
      .buf_wr_data(buf_wr_data),
      .plane_wr_en(plane_wr_en),
      .plane_wr_set(plane_wr_set),
      .plane_wr_sense(plane_wr_sense),
      .plane_wr_col(plane_wr_col),
      .plane_wr_data(plane_wr_data),
      .err_stray(err_stray)
  );

  // CODEWORD BUFFER
  // The buffer is attached so that soft reads are checked from the sense stream to the bins.
  logic                        core_rd_en = 1'b0;
  logic                        core_rd_set = 1'b0;
  logic [`PLS_BANK_ADDR_W-1:0] core_rd_addr_a = '0;
  logic [`PLS_BANK_ADDR_W-1:0] core_rd_addr_b = '0;
  logic [    `PLS_BIN_W*Z-1:0] core_rd_bins_a;
  logic [    `PLS_BIN_W*Z-1:0] core_rd_bins_b;
  logic [               Z-1:0] chk_rd_data;
  logic [               Z-1:0] out_rd_data;

  pls_cw_buffer #(
      .Z(Z),
      .NUM_CORES(1),
      .BF_ENGINES(1)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(buf_wr_en),
      .wr_slot(buf_wr_slot),
      .wr_col(buf_wr_col),
      .wr_data(buf_wr_data),
      .plane_wr_en(plane_wr_en),
      .plane_wr_set(plane_wr_set),
      .plane_wr_sense(plane_wr_sense),
      .plane_wr_col(plane_wr_col),
      .plane_wr_data(plane_wr_data),
      .core_rd_en(core_rd_en),
      .core_rd_slot(3'd0),
      .core_rd_soft(1'b1),
      .core_rd_set(core_rd_set),
      .core_rd_addr_a(core_rd_addr_a),
      .core_rd_addr_b(core_rd_addr_b),
      .core_rd_bins_a(core_rd_bins_a),
      .core_rd_bins_b(core_rd_bins_b),
      .chk_rd_en(1'b0),
      .chk_rd_slot(3'd0),
      .chk_rd_col(8'd0),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(1'b0),
      .out_rd_slot(3'd0),
      .out_rd_col(8'd0),
      .out_rd_data(out_rd_data),
      .bf_rd_en(1'b0),
      .bf_rd_slot(3'd0),
      .bf_rd_addr(7'd0),
      .bf_rd_bits_a(),
      .bf_rd_bits_b()
  );

  // TEST STATE
  typedef struct {
    int rid;
    int sense;
    int action;
    int retries;
    int slot;
    int beats;
    bit check_stats;  // weight and zero count are those of a whole codeword
    int weight;
    int zeros;
    int crc_ok;
    bit is_soft;
    int set;
    bit fmt;  // 1 for a read of a 2 KiB codeword
  } packet_t;

  packet_t lookups[$];  // answers still to give, in packet order
  packet_t results[$];  // results still due, in packet order
  logic [Z+8+`PLS_SLOT_W-1:0] writes[$];  // {slot, column, data} still due
  logic [Z+8+3:0] plane_writes[$];  // {set, sense, column, data} still due
  longint last_beat_cycle[$];

  string test_name;
  int packets;
  int gap_percent;
  int ready_percent;
  int fmt_percent;  // share of reads in the 2 KiB format
  int errors = 0;
  int fmt_results[2] = '{0, 0};  // good hard results per format
  int wrong_length[2] = '{0, 0};  // results of packets with the other format's length
  int crc_pass_2k = 0;
  int zero_weight_2k = 0;
  int drops_sent = 0;
  int strays_seen = 0;
  int results_seen = 0;
  int writes_seen = 0;
  int plane_writes_seen = 0;
  int latency_max = 0;
  int latency_checked = 0;
  bit [Z-1:0] beat_data[MaxBeats];
  longint first_beat_cycle = -1;
  longint final_beat_cycle = 0;

  // SOFT READS
  typedef struct {
    bit active;
    int rid;
    int next_sense;
    int slot;
    int mode;  // 0 sparse flips of sense 0, 1 random senses, 2 copies of sense 0
    bit fmt;
  } soft_read_t;

  soft_read_t reads[Sets];
  bit verifying[Sets];
  bit set_fmt[Sets];  // format of the read loaded last on each set
  int sets_to_read[$];  // sets whose sense-6 result arrived, for the core reader
  bit reader_busy = 0;
  int epoch = 0;  // counts resets, so that a read of the planes cut by reset is abandoned
  int bins_handle[Sets];
  int sense_handle;
  logic [Z-1:0] soft_data[Sets][Senses][Cols];
  int soft_loads_checked = 0;
  int soft_loads_2k = 0;
  int bin_words_checked = 0;
  int reads_while_loading = 0;
  int next_rid = 0;
  int bank_col[2][BankCols];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    $error("%s", message);
  endfunction

  // SEQUENCER LOOKUP MODEL
  always @(posedge clk) begin
    hdr_resp_valid <= 1'b0;
    if (rst_n && hdr_valid) begin
      if (lookups.size() == 0) begin
        fail("lookup with no packet on the stream");
      end else begin
        if (hdr_rid != lookups[0].rid[`PLS_RID_W-1:0] || hdr_sense != lookups[0].sense[2:0]) begin
          fail($sformatf(
               "lookup rid %0d sense %0d, packet has %0d/%0d",
               hdr_rid,
               hdr_sense,
               lookups[0].rid,
               lookups[0].sense
               ));
        end
        hdr_resp_valid <= 1'b1;
        hdr_resp_slot  <= lookups[0].slot[`PLS_SLOT_W-1:0];
        hdr_resp_soft  <= lookups[0].is_soft;
        hdr_resp_set   <= 1'(lookups[0].set);
        hdr_resp_fmt   <= lookups[0].fmt;
        if (lookups[0].retries > 0) begin
          hdr_resp_action <= `PLS_HDR_RETRY;
          lookups[0].retries--;
        end else begin
          hdr_resp_action <= lookups[0].action[1:0];
          void'(lookups.pop_front());
        end
      end
    end
  end

  // RESULT AND WRITE MONITORS
  bit res_pending = 0;

  always @(posedge clk) begin
    int latency;
    packet_t expect_packet;
    bit good;
    if (rst_n && err_stray) strays_seen++;

    if (rst_n && m_res_valid && !res_pending && last_beat_cycle.size() > 0) begin
      latency = int'(cycle - last_beat_cycle.pop_front());
      if (ready_percent == 100) begin
        latency_checked++;
        if (latency > latency_max) latency_max = latency;
        if (latency > ResultLatency)
          fail($sformatf("result %0d cycles after the last beat", latency));
      end
    end
    res_pending = rst_n && m_res_valid && !m_res_ready;

    if (rst_n && m_res_valid && m_res_ready) begin
      results_seen++;
      if (results.size() == 0) begin
        fail("result with none due");
      end else begin
        expect_packet = results.pop_front();
        good = expect_packet.beats == cols_of(expect_packet.fmt);
        if (expect_packet.beats == cols_of(!expect_packet.fmt)) wrong_length[expect_packet.fmt]++;
        if (good && expect_packet.sense == 0) begin
          fmt_results[expect_packet.fmt]++;
          if (expect_packet.fmt && m_res_crc_ok) crc_pass_2k++;
          if (expect_packet.fmt && m_res_weight == 0) zero_weight_2k++;
        end
        if (m_res_rid != expect_packet.rid[`PLS_RID_W-1:0] || m_res_sense != expect_packet.sense[2:0]
            || m_res_slot != expect_packet.slot[`PLS_SLOT_W-1:0] || m_res_good != good) begin
          fail($sformatf(
               "result rid %0d sense %0d slot %0d good %0d, expected %0d/%0d/%0d/%0d",
               m_res_rid,
               m_res_sense,
               m_res_slot,
               m_res_good,
               expect_packet.rid,
               expect_packet.sense,
               expect_packet.slot,
               good
               ));
        end
        if (expect_packet.check_stats && (m_res_weight != expect_packet.weight
            || m_res_zeros != expect_packet.zeros)) begin
          fail($sformatf(
               "rid %0d format %0d weight %0d zeros %0d, model %0d and %0d",
               expect_packet.rid,
               expect_packet.fmt,
               m_res_weight,
               m_res_zeros,
               expect_packet.weight,
               expect_packet.zeros
               ));
        end
        if (expect_packet.sense != 0 && (m_res_weight != 0 || m_res_zeros != 0)) begin
          fail($sformatf(
               "sense %0d result with weight %0d zeros %0d",
               expect_packet.sense,
               m_res_weight,
               m_res_zeros
               ));
        end
        if (expect_packet.is_soft && expect_packet.sense == Senses - 1 && good) begin
          sets_to_read.push_back(expect_packet.set);
        end
        if (m_res_crc_ok != (good && expect_packet.sense == 0 && expect_packet.crc_ok != 0)) begin
          fail($sformatf(
               "rid %0d crc_ok %0d, model %0d, good %0d",
               expect_packet.rid,
               m_res_crc_ok,
               expect_packet.crc_ok,
               good
               ));
        end
      end
    end

    if (rst_n && plane_wr_en) begin
      plane_writes_seen++;
      if (plane_writes.size() == 0) begin
        fail("plane write with none due");
      end else begin
        if ({plane_wr_set, plane_wr_sense, plane_wr_col, plane_wr_data} != plane_writes[0]) begin
          fail($sformatf(
               "plane write set %0d sense %0d column %0d differs",
               plane_wr_set,
               plane_wr_sense,
               plane_wr_col
               ));
        end
        void'(plane_writes.pop_front());
      end
    end

    if (rst_n && buf_wr_en) begin
      writes_seen++;
      if (writes.size() == 0) begin
        fail("buffer write with none due");
      end else if ({buf_wr_slot, buf_wr_col, buf_wr_data} != writes[0]) begin
        fail($sformatf("buffer write slot %0d column %0d differs", buf_wr_slot, buf_wr_col));
        void'(writes.pop_front());
      end else begin
        void'(writes.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    m_res_ready <= $urandom_range(99) < ready_percent;
  end

  // PACKET BUILDING
  function automatic int cols_of(input bit fmt);
    return fmt ? Cols2k : Cols;
  endfunction

  function automatic int info_cols_of(input bit fmt);
    return fmt ? InfoCols2k : InfoCols4k;
  endfunction

  function automatic bit pick_fmt();
    return fmt_percent > 0 && $urandom_range(99) < fmt_percent;
  endfunction

  // REFERENCE CHECKS
  // Syndrome weight, zero count and CRC of the beats, worked out bit by bit from the code's
  // base matrix, so that the 2 KiB results need no model support. The 4 KiB results are
  // compared with the model as well, which checks this reference itself.
  function automatic int reference_weight(input bit fmt);
    bit [Z-1:0] rows[16];
    bit [2*Z-1:0] doubled;
    int weight = 0;
    foreach (rows[row]) rows[row] = '0;
    for (int col = 0; col < cols_of(fmt); col++) begin
      int edges = fmt ? int'(pls_col_weight_2k(8'(col))) : int'(pls_col_weight(8'(col)));
      doubled = {beat_data[col], beat_data[col]};
      for (int k = 0; k < edges; k++) begin
        int row = fmt ? int'(pls_col_row_2k(8'(col), 2'(k))) : int'(pls_col_row(8'(col), 2'(k)));
        int shift = fmt ? int'(pls_col_shift_2k(8'(col), 2'(k), Z == 64))
            : int'(pls_col_shift(8'(col), 2'(k), Z == 64));
        bit [2*Z-1:0] rotated = doubled >> shift;
        rows[row] ^= rotated[Z-1:0];
      end
    end
    foreach (rows[row]) weight += $countones(rows[row]);
    return weight;
  endfunction

  function automatic int reference_zeros(input bit fmt);
    int zeros = 0;
    for (int col = 0; col < cols_of(fmt); col++) zeros += Z - $countones(beat_data[col]);
    return zeros;
  endfunction

  // CRC-32C over the information columns up to the stored CRC in the last 32 bits of the last
  // information column, bytes in bit order.
  byte unsigned crc_bytes[InfoCols4k*32];

  function automatic int reference_crc(input bit fmt);
    int col_bytes = Z / 8;
    int info = info_cols_of(fmt);
    for (int col = 0; col < info; col++)
      for (int b = 0; b < col_bytes; b++) crc_bytes[col*col_bytes+b] = beat_data[col][8*b+:8];
    return pls_dpi_crc32c(crc_bytes, info * col_bytes - 4);
  endfunction

  function automatic bit reference_crc_pass(input bit fmt);
    return reference_crc(fmt) == int'(beat_data[info_cols_of(fmt)-1][Z-32+:32]);
  endfunction

  function automatic void insert_crc(input bit fmt);
    beat_data[info_cols_of(fmt)-1][Z-32+:32] = 32'(reference_crc(fmt));
  endfunction

  function automatic void load_codeword(input int handle, inout packet_t packet);
    bit [255:0] column;
    for (int col = 0; col < Cols; col++) begin
      void'(pls_cw_get_col(handle, col, column));
      beat_data[col] = column[Z-1:0];
    end
    packet.weight = pls_cw_syndrome_weight(handle);
    packet.zeros = pls_cw_zero_count(handle);
    packet.crc_ok = pls_cw_crc_pass(handle);
    packet.check_stats = packet.beats >= Cols;
    if (fmt_percent > 0 && (packet.weight != reference_weight(0)
        || packet.zeros != reference_zeros(0) || packet.crc_ok != int'(reference_crc_pass(0)))) begin
      fail("the testbench reference disagrees with the model on a 4 KiB codeword");
    end
  endfunction

  function automatic void random_beats(input int first);
    for (int beat = first; beat < MaxBeats; beat++) begin
      for (int word = 0; word < Z / 32; word++) beat_data[beat][word*32+:32] = $urandom;
    end
  endfunction

  function automatic void flip_bits(input int count, input int col_first, input int col_last);
    repeat (count) begin
      int col = $urandom_range(col_last, col_first);
      int bit_index = $urandom_range(Z - 1);
      beat_data[col][bit_index] = ~beat_data[col][bit_index];
    end
  endfunction

  function automatic int pick_length(input int kind, input bit fmt = 1'b0);
    case (kind)
      KindShort: return $urandom_range(cols_of(fmt) - 1, 1);
      KindLong:  return $urandom_range(MaxBeats, cols_of(fmt) + 1);
      KindOther: return cols_of(!fmt);
      default:   return cols_of(fmt);
    endcase
  endfunction

  // The model's 2 KiB results for the beats, which must agree with the reference.
  function automatic void check_2k_reference(input packet_t packet);
    bit [255:0] column = '0;
    int handle = pls_cw_alloc();
    void'(pls_cw_set_format(handle, PLS_FMT_2K));
    for (int col = 0; col < Cols2k; col++) begin
      column[Z-1:0] = beat_data[col];
      void'(pls_cw_set_col(handle, col, column));
    end
    if (pls_cw_syndrome_weight(handle) != packet.weight || pls_cw_zero_count(handle) != packet.zeros
        || pls_cw_crc_pass(handle) != packet.crc_ok) begin
      fail($sformatf(
           "2 KiB reference weight %0d zeros %0d CRC %0d, model %0d, %0d and %0d",
           packet.weight,
           packet.zeros,
           packet.crc_ok,
           pls_cw_syndrome_weight(handle),
           pls_cw_zero_count(handle),
           pls_cw_crc_pass(handle)
           ));
    end
    pls_cw_free(handle);
  endfunction

  function automatic void load_model_2k(input int flips, input int parity_only);
    bit [255:0] column;
    int handle = pls_cw_alloc();
    void'(pls_cw_set_format(handle, PLS_FMT_2K));
    void'(pls_cw_random(handle, 1));
    if (flips > 0) void'(pls_cw_flip_n(handle, flips, parity_only ? InfoCols2k : 0, Cols2k - 1));
    for (int col = 0; col < Cols2k; col++) begin
      void'(pls_cw_get_col(handle, col, column));
      beat_data[col] = column[Z-1:0];
    end
    pls_cw_free(handle);
  endfunction

  // A 2 KiB codeword of one of several kinds. The rebuild start codeword of the table is a
  // valid codeword whose CRC field holds the CRC of zero data, so it gives an error-free
  // codeword with a passing CRC without the model's encoder.
  function automatic void make_2k_beats(inout packet_t packet);
    bit [`PLS_MAX_Z-1:0] start_column;
    random_beats(0);
    case ($urandom_range(9))
      0: insert_crc(1);
      1: begin
        insert_crc(1);
        flip_bits($urandom_range(60, 1), 0, Cols2k - 1);
      end
      2: begin
        for (int col = 0; col < Cols2k; col++) begin
          for (int word = 0; word < Z / 32; word++)
            beat_data[col][word*32+:32] &= $urandom & $urandom & $urandom;
        end
        insert_crc(1);
      end
      3: for (int col = 0; col < Cols2k; col++) beat_data[col] = '1;
      4: for (int col = 0; col < Cols2k; col++) beat_data[col] = '0;
      5, 6: begin
        for (int col = 0; col < Cols2k; col++) begin
          start_column = pls_rebuild_init_col_2k(8'(col), Z == 64);
          beat_data[col] = start_column[Z-1:0];
        end
        // Errors in the parity columns only, or a few anywhere
        if ($urandom_range(1)) flip_bits($urandom_range(8, 1), InfoCols2k, Cols2k - 1);
        else if ($urandom_range(1)) flip_bits($urandom_range(8, 1), 0, Cols2k - 1);
      end
      7: load_model_2k(0, 0);
      8: load_model_2k($urandom_range(40, 1), $urandom_range(1));
      default: ;
    endcase
    packet.weight = reference_weight(1);
    packet.zeros = reference_zeros(1);
    packet.crc_ok = reference_crc_pass(1);
    packet.check_stats = packet.beats >= Cols2k;
    check_2k_reference(packet);
  endfunction

  // Hard reads of several kinds: error-free, noisy, heavy, erased, and a valid codeword
  // whose stored CRC is wrong.
  function automatic packet_t make_hard(input int rid, input int kind, input bit fmt = pick_fmt());
    packet_t packet;
    int handle;
    packet.rid = rid;
    packet.sense = 0;
    packet.action = `PLS_HDR_ACCEPT;
    packet.retries = 0;
    packet.slot = $urandom_range(`PLS_SLOTS - 1);
    packet.fmt = fmt;
    packet.beats = pick_length(kind, fmt);
    packet.is_soft = 0;
    packet.set = 0;
    if (fmt) begin
      make_2k_beats(packet);
      return packet;
    end
    handle = pls_cw_alloc();
    case ($urandom_range(
        5
    ))
      0: void'(pls_cw_random(handle, 1));
      1: begin
        void'(pls_cw_random(handle, 1));
        void'(pls_cw_flip_n(handle, $urandom_range(60, 1), 0, Cols - 1));
      end
      2: begin
        void'(pls_cw_random(handle, 1));
        void'(pls_cw_flip_n(handle, $urandom_range(3000, 500), 0, Cols - 1));
      end
      3: void'(pls_cw_all_ones(handle));
      4: void'(pls_cw_random(handle, 0));
      default: begin
        void'(pls_cw_random(handle, 1));
        void'(pls_cw_flip_n(handle, 4, 130, Cols - 1));
      end
    endcase
    random_beats(Cols);
    load_codeword(handle, packet);
    pls_cw_free(handle);
    return packet;
  endfunction

  function automatic packet_t make_other(input int rid);
    packet_t packet;
    packet.rid = rid;
    packet.sense = $urandom_range(6, 1);
    packet.action = `PLS_HDR_ACCEPT;
    packet.retries = 0;
    packet.slot = $urandom_range(`PLS_SLOTS - 1);
    packet.fmt = pick_fmt();
    packet.beats = pick_length($urandom_range(fmt_percent > 0 ? 3 : 2), packet.fmt);
    packet.check_stats = 0;
    packet.crc_ok = 0;
    // A hard read that names another sense is consumed and written nowhere.
    packet.is_soft = 0;
    packet.set = 0;
    random_beats(0);
    return packet;
  endfunction

  function automatic void expect_beat(input packet_t packet, input int beat);
    if (beat >= cols_of(packet.fmt)) return;
    if (packet.sense == 0) begin
      writes.push_back({packet.slot[`PLS_SLOT_W-1:0], beat[7:0], beat_data[beat]});
    end
    if (packet.is_soft) begin
      plane_writes.push_back({packet.set[0], packet.sense[2:0], beat[7:0], beat_data[beat]});
    end
  endfunction

  // STREAM DRIVER
  // With presented set, the first beat is already on the stream and the packet is queued.
  task automatic drive_packet(input packet_t packet, input bit presented = 1'b0);
    int beat = 0;
    bit accept = packet.action == `PLS_HDR_ACCEPT;
    if (!presented) begin
      if (packet.action == `PLS_HDR_DROP) drops_sent++;
      lookups.push_back(packet);
      if (accept) results.push_back(packet);
    end
    while (beat < packet.beats) begin
      @(negedge clk);
      if ($urandom_range(99) < gap_percent && !(presented && beat == 0)) begin
        s_sense_tvalid <= 1'b0;
        @(negedge clk);
      end
      s_sense_tvalid <= 1'b1;
      s_sense_tdata  <= beat_data[beat];
      s_sense_tlast  <= beat == packet.beats - 1;
      s_sense_tuser  <= {packet.sense[2:0], packet.rid[`PLS_RID_W-1:0]};
      do @(posedge clk); while (!(s_sense_tvalid && s_sense_tready));
      if (accept) expect_beat(packet, beat);
      if (accept && beat == packet.beats - 1) last_beat_cycle.push_back(cycle);
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      final_beat_cycle = cycle;
      beat++;
    end
    @(negedge clk);
    s_sense_tvalid <= 1'b0;
    s_sense_tlast  <= 1'b0;
  endtask

  task automatic wait_drained();
    int waited = 0;
    while ((results.size() != 0 || writes.size() != 0 || plane_writes.size() != 0 ||
            sets_to_read.size() != 0 || reader_busy) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (results.size() != 0) fail($sformatf("%0d results never came", results.size()));
    if (writes.size() != 0) fail($sformatf("%0d buffer writes never came", writes.size()));
    if (plane_writes.size() != 0)
      fail($sformatf("%0d plane writes never came", plane_writes.size()));
  endtask

  // Reset in the middle of a packet, with every output checked while reset is held. The
  // channel is reset with the block, so the packet is abandoned.
  task automatic reset_mid_packet(input packet_t packet, input int cut, output packet_t next);
    lookups.push_back(packet);
    for (int beat = 0; beat < cut; beat++) begin
      @(negedge clk);
      s_sense_tvalid <= 1'b1;
      s_sense_tdata  <= beat_data[beat];
      s_sense_tlast  <= 1'b0;
      s_sense_tuser  <= {packet.sense[2:0], packet.rid[`PLS_RID_W-1:0]};
      do @(posedge clk); while (!(s_sense_tvalid && s_sense_tready));
      expect_beat(packet, beat);
    end
    @(negedge clk);
    rst_n <= 1'b0;
    epoch++;
    for (int hold = 0; hold < 4; hold++) begin
      @(posedge clk);
      if (s_sense_tready || hdr_valid || m_res_valid || buf_wr_en || plane_wr_en || err_stray) begin
        fail("an output is active in reset");
      end
    end
    lookups.delete();
    results.delete();
    writes.delete();
    plane_writes.delete();
    sets_to_read.delete();
    foreach (reads[set]) reads[set].active = 0;
    last_beat_cycle.delete();
    s_sense_tvalid <= 1'b0;
    next = make_hard(100, KindGood);
    lookups.push_back(next);
    results.push_back(next);
    @(negedge clk);
    s_sense_tvalid <= 1'b1;
    s_sense_tdata <= beat_data[0];
    s_sense_tlast <= 1'b0;
    s_sense_tuser <= {next.sense[2:0], next.rid[`PLS_RID_W-1:0]};
    rst_n <= 1'b1;
  endtask

  // A reset of one cycle after some beats of a packet, with nothing presented after it. The
  // checkers stay on through the reset and the quiet cycles after it.
  task automatic reset_pulse(input packet_t packet, input int cut);
    lookups.push_back(packet);
    for (int beat = 0; beat < cut; beat++) begin
      @(negedge clk);
      s_sense_tvalid <= 1'b1;
      s_sense_tdata  <= beat_data[beat];
      s_sense_tlast  <= 1'b0;
      s_sense_tuser  <= {packet.sense[2:0], packet.rid[`PLS_RID_W-1:0]};
      do @(posedge clk); while (!(s_sense_tvalid && s_sense_tready));
      expect_beat(packet, beat);
    end
    @(negedge clk);
    s_sense_tvalid <= 1'b0;
    rst_n <= 1'b0;
    epoch++;
    @(posedge clk);
    if (s_sense_tready || hdr_valid || m_res_valid || buf_wr_en || plane_wr_en || err_stray) begin
      fail("an output is active in the reset cycle");
    end
    lookups.delete();
    results.delete();
    writes.delete();
    plane_writes.delete();
    sets_to_read.delete();
    foreach (reads[set]) reads[set].active = 0;
    last_beat_cycle.delete();
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (QuietCycles) @(negedge clk);
  endtask

  // SOFT PACKETS
  function automatic packet_t make_soft(input int set, input int kind);
    packet_t packet;
    int sense = reads[set].next_sense;
    if (sense == 0) begin
      packet = make_hard(reads[set].rid, kind, reads[set].fmt);
    end else begin
      packet.fmt = reads[set].fmt;
      packet.beats = pick_length(kind, packet.fmt);
      packet.check_stats = 0;
      packet.crc_ok = 0;
      packet.weight = 0;
      packet.zeros = 0;
      random_beats(Cols);
      for (int col = 0; col < Cols; col++) begin
        for (int word = 0; word < Z / 32; word++) begin
          logic [31:0] base = soft_data[set][0][col][word*32+:32];
          case (reads[set].mode)
            0: beat_data[col][word*32+:32] = base ^ ($urandom & $urandom & $urandom);
            1: beat_data[col][word*32+:32] = $urandom;
            default: beat_data[col][word*32+:32] = base;
          endcase
        end
      end
    end
    packet.rid = reads[set].rid;
    packet.sense = sense;
    packet.action = `PLS_HDR_ACCEPT;
    packet.retries = 0;
    packet.slot = reads[set].slot;
    packet.is_soft = 1;
    packet.set = set;
    for (int col = 0; col < Cols; col++) soft_data[set][sense][col] = beat_data[col];
    return packet;
  endfunction

  function automatic void model_bins(input int set);
    for (int sense = 0; sense < Senses; sense++) begin
      for (int col = 0; col < Cols; col++) begin
        bit [255:0] column = '0;
        column[Z-1:0] = soft_data[set][sense][col];
        void'(pls_cw_set_col(sense_handle, col, column));
      end
      void'(pls_bins_set_sense(bins_handle[set], sense, sense_handle));
    end
  endfunction

  // Drives the next sense of the soft read on a set, opening a new read when none is active.
  task automatic drive_soft(input int set);
    packet_t packet;
    int kind = $urandom_range(19) == 0 ? 1 + $urandom_range(1) : KindGood;
    if (!reads[set].active) begin
      reads[set].active = 1;
      reads[set].rid = next_rid;
      reads[set].next_sense = 0;
      reads[set].slot = $urandom_range(`PLS_SLOTS - 2);
      reads[set].mode = $urandom_range(2);
      reads[set].fmt = pick_fmt();
      next_rid = (next_rid + 1) % 128;
    end
    packet = make_soft(set, kind);
    drive_packet(packet);
    if (packet.beats != cols_of(packet.fmt)) begin
      // A wrong length fails the read, and the set is free for the next one.
      reads[set].active = 0;
    end else if (packet.sense == Senses - 1) begin
      model_bins(set);
      set_fmt[set] = packet.fmt;
      reads[set].active = 0;
      verifying[set] = 1;
    end else begin
      reads[set].next_sense++;
    end
  endtask

  // CORE READER
  // Once a set is loaded, all of its column pairs are read back as a core would.
  // Columns past the end of a 2 KiB codeword hold older data and are not compared.
  typedef struct {
    bit valid;
    bit check_a;
    bit check_b;
    logic [3*Z-1:0] bins_a;
    logic [3*Z-1:0] bins_b;
  } bin_read_t;

  bin_read_t read_pipe[ReadLatency];

  function automatic logic [3*Z-1:0] model_col(input int set, input int col);
    bit [767:0] bin_bits;
    void'(pls_bins_get_col(bins_handle[set], col, bin_bits));
    return bin_bits[3*Z-1:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_pipe[stage]) read_pipe[stage].valid = 0;
    end else begin
      if (read_pipe[ReadLatency-1].valid) begin
        bin_words_checked += 2;
        if (read_pipe[ReadLatency-1].check_a && core_rd_bins_a !== read_pipe[ReadLatency-1].bins_a)
          fail("bank A bins differ from the model");
        if (read_pipe[ReadLatency-1].check_b && core_rd_bins_b !== read_pipe[ReadLatency-1].bins_b)
          fail("bank B bins differ from the model");
      end
      for (int stage = ReadLatency - 1; stage > 0; stage--) read_pipe[stage] = read_pipe[stage-1];
      read_pipe[0].valid = core_rd_en;
      if (core_rd_en) begin
        read_pipe[0].check_a = bank_col[0][core_rd_addr_a] < cols_of(set_fmt[core_rd_set]);
        read_pipe[0].check_b = bank_col[1][core_rd_addr_b] < cols_of(set_fmt[core_rd_set]);
        read_pipe[0].bins_a = model_col(core_rd_set, bank_col[0][core_rd_addr_a]);
        read_pipe[0].bins_b = model_col(core_rd_set, bank_col[1][core_rd_addr_b]);
      end
    end
  end

  task automatic core_reader();
    forever begin
      int set;
      int start_epoch;
      @(negedge clk);
      if (sets_to_read.size() == 0) continue;
      set = sets_to_read.pop_front();
      reader_busy = 1;
      start_epoch = epoch;
      repeat ($urandom_range(3)) @(negedge clk);
      for (int pair = 0; pair < BankCols && epoch == start_epoch; pair++) begin
        if (reads[1-set].active && reads[1-set].next_sense > 0) reads_while_loading++;
        core_rd_en <= 1'b1;
        core_rd_set <= 1'(set);
        core_rd_addr_a <= 7'(pair);
        core_rd_addr_b <= 7'(BankCols - 1 - pair);
        @(negedge clk);
        core_rd_en <= 1'b0;
        if ($urandom_range(3) == 0) @(negedge clk);
      end
      core_rd_en <= 1'b0;
      if (epoch == start_epoch) soft_loads_checked++;
      if (epoch == start_epoch && set_fmt[set]) soft_loads_2k++;
      repeat (ReadLatency + 1) @(negedge clk);
      verifying[set] = 0;
      reader_busy = 0;
    end
  endtask

  // TEST SEQUENCES
  task automatic run_hard();
    for (int index = 0; index < packets; index++) begin
      drive_packet(make_hard(index % 256, KindGood));
    end
  endtask

  task automatic run_malformed();
    for (int index = 0; index < packets; index++) begin
      packet_t packet;
      int pick = $urandom_range(9);
      if (pick < 3) begin
        packet = make_hard(index % 256, KindGood);
      end else if (pick < 5) begin
        packet = make_hard(index % 256, 1 + $urandom_range(fmt_percent > 0 ? 2 : 1));
      end else if (pick < 7) begin
        packet = make_other(index % 256);
      end else begin
        packet = make_hard(index % 256, $urandom_range(2));
        packet.action = pick == 7 ? `PLS_HDR_DROP : `PLS_HDR_FAIL;
      end
      if ($urandom_range(3) == 0) packet.retries = $urandom_range(3, 1);
      drive_packet(packet);
    end
  endtask

  // Soft reads on both sets mixed with hard packets. A set is loaded again only after the core
  // reader has checked it, so one set is read while the other loads.
  task automatic run_soft(input int count);
    for (int index = 0; index < count; index++) begin
      int set = $urandom_range(1);
      if (verifying[set]) set = 1 - set;
      if ($urandom_range(9) < 2 || verifying[set]) begin
        drive_packet(make_hard(128 + index % 128, KindGood));
      end else begin
        drive_soft(set);
      end
    end
  endtask

  // Each format with its own length, the other format's length, and one beat either side of
  // each, in both orders and back to back.
  task automatic run_wrong_length();
    int lengths[2][5] = '{'{Cols, Cols2k, Cols - 1, Cols + 1, Cols2k + 1},
                          '{Cols2k, Cols, Cols2k - 1, Cols2k + 1, Cols - 1}};
    for (int round = 0; round < packets; round++) begin
      for (int fmt = 0; fmt < 2; fmt++) begin
        for (int pick = 0; pick < 5; pick++) begin
          packet_t packet = make_hard(round % 256, KindGood, 1'(fmt));
          packet.beats = lengths[fmt][pick];
          packet.check_stats = packet.beats >= cols_of(packet.fmt);
          drive_packet(packet);
        end
      end
    end
  endtask

  task automatic run_soft_reset();
    packet_t next;
    for (int round = 0; round < 3; round++) begin
      int set = $urandom_range(1);
      run_soft(packets / 3);
      while (verifying[0] || verifying[1]) @(negedge clk);
      // The packet cut by reset belongs to a soft read that has taken some of its senses.
      repeat ($urandom_range(
          4
      )) begin
        if (!reads[set].active || reads[set].next_sense < Senses - 1) drive_soft(set);
      end
      if (!reads[set].active) begin
        reads[set].active = 1;
        reads[set].rid = 120 + round;
        reads[set].next_sense = 0;
        reads[set].slot = 0;
        reads[set].mode = 1;
        reads[set].fmt = pick_fmt();
      end
      begin
        packet_t cut_packet = make_soft(set, KindGood);
        reset_mid_packet(cut_packet, $urandom_range(cols_of(cut_packet.fmt) - 1, 1), next);
      end
      foreach (verifying[index]) verifying[index] = 0;
      drive_packet(next, 1'b1);
    end
    run_soft(packets / 3);
  endtask

  task automatic run_reset();
    packet_t next;
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < packets / 3; index++) begin
        drive_packet(make_hard(index, KindGood));
      end
      begin
        packet_t cut_packet = make_hard(200 + round, KindGood);
        reset_mid_packet(cut_packet, $urandom_range(cols_of(cut_packet.fmt) - 1, 1), next);
      end
      drive_packet(next, 1'b1);
    end
    for (int index = 0; index < 4; index++) drive_packet(make_hard(index, KindGood));
  endtask

  // The first pulse comes after the first beat of a 2 KiB packet, and the others after a
  // random beat of either format.
  task automatic run_reset_pulse();
    for (int round = 0; round < packets; round++) begin
      packet_t cut_packet = make_hard(200 + round, KindGood, round == 0 ? 1'b1 : pick_fmt());
      drive_packet(make_hard(round, KindGood));
      reset_pulse(cut_packet, round == 0 ? 1 : $urandom_range(cols_of(cut_packet.fmt) - 1, 1));
      drive_packet(make_hard(100 + round, KindGood));
      wait_drained();
    end
  endtask

  initial begin
    int  seed;
    real per_packet;
    seed = int'($urandom_range(32767));
    if (!$value$plusargs("test=%s", test_name)) test_name = "hard";
    if (!$value$plusargs("packets=%d", packets)) packets = 24;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("fmt2k=%d", fmt_percent)) fmt_percent = 0;
    void'($value$plusargs("seed=%d", seed));
    void'(pls_model_init(Z, seed));
    bins_handle[0] = pls_bins_alloc();
    bins_handle[1] = pls_bins_alloc();
    sense_handle   = pls_cw_alloc();
    foreach (reads[set]) begin
      reads[set].active = 0;
      verifying[set] = 0;
      set_fmt[set] = 0;
    end
    begin
      automatic int count[2] = '{0, 0};
      for (int col = 0; col < Cols; col++) begin
        automatic int bank = pls_col_bank(8'(col));
        bank_col[bank][count[bank]] = col;
        count[bank]++;
      end
    end
    s_sense_tvalid = 1'b0;
    s_sense_tlast = 1'b0;
    s_sense_tdata = '0;
    s_sense_tuser = '0;
    m_res_ready = 1'b1;
    hdr_resp_valid = 1'b0;
    hdr_resp_action = '0;
    hdr_resp_slot = '0;
    hdr_resp_soft = 1'b0;
    hdr_resp_set = 1'b0;
    hdr_resp_fmt = 1'b0;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;

    fork
      core_reader();
      begin
        case (test_name)
          "malformed": run_malformed();
          "wrong_length": run_wrong_length();
          "reset": run_reset();
          "reset_pulse": run_reset_pulse();
          "soft": run_soft(packets);
          "soft_reset": run_soft_reset();
          default: run_hard();
        endcase
        wait_drained();
      end
      begin
        repeat (TimeoutCycles) @(posedge clk);
        fail("time-out");
      end
    join_any
    disable fork;

    if (strays_seen != drops_sent)
      fail($sformatf("%0d stray pulses for %0d dropped packets", strays_seen, drops_sent));
    if (test_name.substr(
            0, 3
        ) == "soft" && (soft_loads_checked < 2 || reads_while_loading == 0)) begin
      fail($sformatf(
           "%0d soft loads read back, %0d reads while the other set loaded",
           soft_loads_checked,
           reads_while_loading
           ));
    end
    if (fmt_percent > 0 || test_name == "wrong_length") begin
      if (fmt_results[1] == 0) fail("no 2 KiB codeword was taken");
      if (fmt_percent < 100 && fmt_results[0] == 0) fail("no 4 KiB codeword was taken");
    end
    if ((test_name == "malformed" && fmt_percent > 0) || test_name == "wrong_length") begin
      if (wrong_length[0] == 0 || wrong_length[1] == 0)
        fail($sformatf("packets of the other length: %0d for 4 KiB reads, %0d for 2 KiB reads",
                       wrong_length[0], wrong_length[1]));
    end
    if (test_name.substr(0, 3) == "soft" && fmt_percent > 0 && soft_loads_2k == 0)
      fail("no 2 KiB soft load was read back");
    if (test_name == "hard" && fmt_percent > 0 && (crc_pass_2k == 0 || zero_weight_2k == 0))
      fail($sformatf("2 KiB results: %0d CRC passes, %0d zero weights", crc_pass_2k,
                     zero_weight_2k));
    if (latency_checked > 0) $display("METRIC ingest_result_latency_max %0d", latency_max);
    // Back-to-back hard packets: the stream must keep up with the block's codeword rate.
    if (test_name == "hard" && gap_percent == 0) begin
      per_packet = real'(final_beat_cycle - first_beat_cycle + 1) / packets;
      $display("METRIC ingest_cycles_per_packet %0.1f", per_packet);
      if (per_packet > (fmt_percent == 100 ? BlockCycles2k : BlockCycles))
        fail($sformatf("%0.1f cycles per packet", per_packet));
    end
    if (errors == 0) begin
      $display(
          "PASS ingest %s Z %0d: %0d results (%0d good 4 KiB and %0d good 2 KiB hard reads, %0d and %0d of the other length), %0d buffer writes, %0d plane writes, %0d strays, worst result latency %0d of %0d checked, %0d soft loads read back (%0d of 2 KiB, %0d bin words, %0d pairs while the other set loaded)",
          test_name, Z, results_seen, fmt_results[0], fmt_results[1], wrong_length[0],
          wrong_length[1], writes_seen, plane_writes_seen, strays_seen, latency_max,
          latency_checked, soft_loads_checked, soft_loads_2k, bin_words_checked, reads_while_loading);
    end else begin
      $display("FAIL ingest %s Z %0d: %0d errors", test_name, Z, errors);
    end
    $finish;
  end

endmodule

module tb_ingest_z64;
  tb_ingest #(.Z(64)) tb ();
endmodule

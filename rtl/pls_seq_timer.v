// Read timer of the recovery sequencer: one count, a deadline per tag and a banked scan.

`include "pls_defs.vh"

module pls_seq_timer (
    input wire        clk,
    input wire        rst_n,
    input wire        sense_count_en,
    input wire [31:0] cfg_read_timeout,

    // READ REQUEST HANDSHAKE
    input wire                  start_valid,
    input wire [`PLS_TAG_W-1:0] start_tag,
    input wire [`PLS_GEN_W-1:0] start_gen,

    // READ-ID STATE
    input wire [           `PLS_TAGS-1:0] outstanding,
    input wire [`PLS_TAGS*`PLS_GEN_W-1:0] gens,
    input wire                            issue_valid,
    input wire [          `PLS_TAG_W-1:0] issue_tag,
    input wire                            fail_valid,
    input wire [          `PLS_TAG_W-1:0] fail_tag,

    // EVENTS
    output wire                  ev_valid,
    input  wire                  ev_ready,
    output wire [`PLS_TAG_W-1:0] ev_tag,
    output wire [`PLS_GEN_W-1:0] ev_gen
);

  // Eight banks of eight deadlines are compared per cycle, so every tag is seen once in eight
  // cycles and a timeout reaches the engine at most ten cycles after the count gets there.
  localparam integer BANKS = 8;
  localparam integer BANK_W = 3;
  localparam integer GROUP_W = `PLS_TAG_W - BANK_W;
  localparam integer GROUPS = 1 << GROUP_W;  // groups of BANKS tags
  localparam integer TIME_W = 33;  // one bit above READ_TIMEOUT so a deadline never aliases
  localparam integer LOW_W = 16;  // the count carries between two short incrementers
  localparam integer SUM_LOW_W = 17;  // lower half of the deadline sum
  localparam integer SUM_HIGH_W = TIME_W - SUM_LOW_W;

  reg  [      TIME_W-1:0] count_reg;
  reg  [   `PLS_TAGS-1:0] run_reg;
  reg  [   `PLS_TAGS-1:0] pending_reg;
  reg  [     GROUP_W-1:0] scan_reg;
  reg  [     GROUP_W-1:0] s1_group_reg;
  reg  [       BANKS-1:0] s1_valid_reg;

  reg                     count_en_reg;
  reg  [      TIME_W-1:0] limit_reg;
  wire [      TIME_W-1:0] limit_value;
  reg  [      TIME_W-1:0] deadline_reg;
  wire [      TIME_W-1:0] stamp_value;
  wire                    start_ok;
  wire [   `PLS_TAGS-1:0] start_mask;
  wire [   `PLS_TAGS-1:0] issue_mask;
  wire [   `PLS_TAGS-1:0] fail_mask;
  wire [   `PLS_TAGS-1:0] taken_mask;
  wire [   `PLS_TAGS-1:0] hit_mask;
  wire [       BANKS-1:0] hit;
  wire [       BANKS-1:0] stamp_rd_skip;
  wire [BANKS*TIME_W-1:0] stamp;

  // COUNT OF COUNTING CYCLES
  // The enable and the limit are registered first to keep the port delays off the adders.
  // Every deadline and comparison sees the same one-cycle-late count, so no read gains or
  // loses a counted cycle by it.
  always @(posedge clk) begin
    if (!rst_n) begin
      count_en_reg <= 1'b0;
      count_reg    <= {TIME_W{1'b0}};
    end else begin
      count_en_reg <= sense_count_en;
      if (count_en_reg) begin
        count_reg[LOW_W-1:0] <= count_reg[LOW_W-1:0] + 1'b1;
        if (&count_reg[LOW_W-1:0]) begin
          count_reg[TIME_W-1:LOW_W] <= count_reg[TIME_W-1:LOW_W] + 1'b1;
        end
      end
    end
  end

  assign limit_value = {1'b0, (cfg_read_timeout == 32'd0) ? 32'hFFFF_FFFF : cfg_read_timeout};

  always @(posedge clk) begin
    if (!rst_n) begin
      limit_reg <= {TIME_W{1'b1}};
    end else begin
      limit_reg <= limit_value;
    end
  end

  // The deadline of a read starting now is kept ready, one count ahead when the count moves.
  // The move enters as the carry of the lower half, and the upper half is added for both of
  // its carries in beside it. The sums are kept apart, or synthesis folds them back into one
  // chain.
  (* keep *) wire [SUM_LOW_W:0] sum_low;
  (* keep *) wire [SUM_HIGH_W-1:0] sum_high;
  (* keep *) wire [SUM_HIGH_W-1:0] sum_high_carry;

  assign sum_low = count_reg[SUM_LOW_W-1:0] + limit_reg[SUM_LOW_W-1:0] + count_en_reg;
  assign sum_high = count_reg[TIME_W-1:SUM_LOW_W] + limit_reg[TIME_W-1:SUM_LOW_W];
  assign sum_high_carry = count_reg[TIME_W-1:SUM_LOW_W] + limit_reg[TIME_W-1:SUM_LOW_W] + 1'b1;

  always @(posedge clk) begin
    deadline_reg <= {sum_low[SUM_LOW_W] ? sum_high_carry : sum_high, sum_low[SUM_LOW_W-1:0]};
  end

  // The deadline is a cycle old at the handshake, so the stamp adds the move of the count at
  // the handshake's edge. Without it a read times out one counted cycle early whenever the sense
  // port counted in the cycle before its handshake.
  assign stamp_value = deadline_reg + {{(TIME_W - 1) {1'b0}}, count_en_reg};

  // START AT THE REQUEST HANDSHAKE
  // A request of a read already abandoned starts nothing.
  assign start_ok   = start_valid && outstanding[start_tag]
      && (gens[start_tag*`PLS_GEN_W+:`PLS_GEN_W] == start_gen);
  assign start_mask = start_ok ? (`PLS_TAGS'd1 << start_tag) : {`PLS_TAGS{1'b0}};
  assign issue_mask = issue_valid ? (`PLS_TAGS'd1 << issue_tag) : {`PLS_TAGS{1'b0}};
  assign fail_mask = fail_valid ? (`PLS_TAGS'd1 << fail_tag) : {`PLS_TAGS{1'b0}};
  assign taken_mask = (ev_valid && ev_ready) ? (`PLS_TAGS'd1 << ev_tag) : {`PLS_TAGS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= {`PLS_TAGS{1'b0}};
    end else begin
      run_reg <= (run_reg & ~issue_mask) | start_mask;
    end
  end

  // SCAN
  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg     <= {GROUP_W{1'b0}};
      s1_valid_reg <= {BANKS{1'b0}};
    end else begin
      scan_reg     <= scan_reg + 1'b1;
      s1_valid_reg <= ~stamp_rd_skip;
    end
  end

  always @(posedge clk) begin
    s1_group_reg <= scan_reg;
  end


  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      wire                  bank_wr = start_ok && (start_tag[BANK_W-1:0] == bank_index);
      wire [    TIME_W-1:0] bank_stamp = stamp[bank_index*TIME_W+:TIME_W];
      wire [    TIME_W-1:0] remaining = count_reg - bank_stamp;
      wire [`PLS_TAG_W-1:0] s1_tag = {s1_group_reg, bank_index[BANK_W-1:0]};

      // A stamp written while it is read is stale, so that tag waits for the next round.
      assign stamp_rd_skip[bank_index] = bank_wr && (start_tag[`PLS_TAG_W-1:BANK_W] == scan_reg);
      assign hit[bank_index] = s1_valid_reg[bank_index] && !(bank_wr && start_tag == s1_tag)
          && run_reg[s1_tag] && outstanding[s1_tag] && !remaining[TIME_W-1];

      pls_ram_1r1w #(
          .WIDTH (TIME_W),
          .DEPTH (1 << GROUP_W),
          .ADDR_W(GROUP_W)
      ) u_stamp (
          .clk    (clk),
          .wr_en  (bank_wr),
          .wr_addr(start_tag[`PLS_TAG_W-1:BANK_W]),
          .wr_data(stamp_value),
          .rd_en  (rst_n && !stamp_rd_skip[bank_index]),
          .rd_addr(scan_reg),
          .rd_data(stamp[bank_index*TIME_W+:TIME_W])
      );
    end
  endgenerate

  assign hit_mask = {{(`PLS_TAGS - BANKS) {1'b0}}, hit} << {s1_group_reg, {BANK_W{1'b0}}};

  // PENDING TIMER EVENTS
  // Malformed-packet failures take the same path, so one event kind serves both. The lowest
  // pending tag is found from the next pending set and registered with it, because the event
  // tag selects the engine's read of the read-ID table in the same cycle. The issue is decided
  // late, so the lowest tag is found both with and without its clear, and the issue selects.
  wire [ `PLS_TAGS-1:0] pending_kept;
  wire [ `PLS_TAGS-1:0] pending_issued;
  wire [ `PLS_TAGS-1:0] pending_next;
  reg  [`PLS_TAG_W-1:0] first_kept;
  reg  [`PLS_TAG_W-1:0] first_issued;
  reg  [`PLS_TAG_W-1:0] ev_tag_reg;

  assign pending_kept = (pending_reg & ~taken_mask) | hit_mask | fail_mask;
  assign pending_issued = (pending_reg & ~taken_mask & ~(`PLS_TAGS'd1 << issue_tag)) | hit_mask
      | fail_mask;
  assign pending_next = issue_valid ? pending_issued : pending_kept;

  // Lowest tag, found per group of eight and then across the groups. The group results are
  // kept, or synthesis chains all tags into one late ripple.
  (* keep *) wire [GROUPS-1:0] kept_any;
  (* keep *) wire [GROUPS-1:0] issued_any;
  (* keep *) wire [GROUPS*BANK_W-1:0] kept_low;
  (* keep *) wire [GROUPS*BANK_W-1:0] issued_low;

  genvar group_index;
  generate
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
      wire [BANKS-1:0] kept_bits = pending_kept[group_index*BANKS+:BANKS];
      wire [BANKS-1:0] issued_bits = pending_issued[group_index*BANKS+:BANKS];
      reg [BANK_W-1:0] kept_first;
      reg [BANK_W-1:0] issued_first;
      integer bit_index;

      always @* begin
        kept_first   = {BANK_W{1'b0}};
        issued_first = {BANK_W{1'b0}};
        for (bit_index = BANKS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (kept_bits[bit_index]) begin
            kept_first = bit_index[BANK_W-1:0];
          end
          if (issued_bits[bit_index]) begin
            issued_first = bit_index[BANK_W-1:0];
          end
        end
      end

      assign kept_any[group_index] = kept_bits != {BANKS{1'b0}};
      assign issued_any[group_index] = issued_bits != {BANKS{1'b0}};
      assign kept_low[group_index*BANK_W+:BANK_W] = kept_first;
      assign issued_low[group_index*BANK_W+:BANK_W] = issued_first;
    end
  endgenerate

  integer group_number;
  always @* begin
    first_kept   = {`PLS_TAG_W{1'b0}};
    first_issued = {`PLS_TAG_W{1'b0}};
    for (group_number = GROUPS - 1; group_number >= 0; group_number = group_number - 1) begin
      if (kept_any[group_number]) begin
        first_kept = {group_number[GROUP_W-1:0], kept_low[group_number*BANK_W+:BANK_W]};
      end
      if (issued_any[group_number]) begin
        first_issued = {group_number[GROUP_W-1:0], issued_low[group_number*BANK_W+:BANK_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {`PLS_TAGS{1'b0}};
      ev_tag_reg  <= {`PLS_TAG_W{1'b0}};
    end else begin
      pending_reg <= pending_next;
      ev_tag_reg  <= issue_valid ? first_issued : first_kept;
    end
  end

  assign ev_tag   = ev_tag_reg;
  assign ev_valid = pending_reg != {`PLS_TAGS{1'b0}};
  assign ev_gen   = gens[ev_tag*`PLS_GEN_W+:`PLS_GEN_W];

endmodule

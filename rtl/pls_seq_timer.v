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
  localparam integer TIME_W = 33;  // one bit above READ_TIMEOUT so a deadline never aliases
  localparam integer LOW_W = 16;  // the count carries between two short incrementers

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
  // The move enters as the carry into the sum, so no select sits ahead of the adder.
  always @(posedge clk) begin
    deadline_reg <= count_reg + limit_reg + {{(TIME_W - 1) {1'b0}}, count_en_reg};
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
  // tag selects the engine's read of the read-ID table in the same cycle.
  wire [`PLS_TAGS-1:0] pending_next;

  assign pending_next = (pending_reg & ~taken_mask & ~issue_mask) | hit_mask | fail_mask;
  reg [`PLS_TAG_W-1:0] first_next;
  reg [`PLS_TAG_W-1:0] ev_tag_reg;

  integer tag_index;
  always @* begin
    first_next = {`PLS_TAG_W{1'b0}};
    for (tag_index = `PLS_TAGS - 1; tag_index >= 0; tag_index = tag_index - 1) begin
      if (pending_next[tag_index]) begin
        first_next = tag_index[`PLS_TAG_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {`PLS_TAGS{1'b0}};
      ev_tag_reg  <= {`PLS_TAG_W{1'b0}};
    end else begin
      pending_reg <= pending_next;
      ev_tag_reg  <= first_next;
    end
  end

  assign ev_tag   = ev_tag_reg;
  assign ev_valid = pending_reg != {`PLS_TAGS{1'b0}};
  assign ev_gen   = gens[ev_tag*`PLS_GEN_W+:`PLS_GEN_W];

endmodule

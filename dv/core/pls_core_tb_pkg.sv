`include "pls_defs.vh"

package pls_core_tb_pkg;

  `include "pls_model_dpi.svh"
  `include "pls_code_table.vh"

  // SIZES
  localparam int MaxZ = `PLS_MAX_Z;
  localparam int Cols = `PLS_COLS;
  localparam int BankCols = `PLS_BANK_COLS;
  localparam int Tags = `PLS_TAGS;
  localparam int Slots = `PLS_SLOTS;
  localparam int Sources = `PLS_SLOTS + `PLS_SOFT_SETS;  // slots, then soft-plane sets
  localparam int Layers = `PLS_LAYERS;
  localparam int Formats = 2;

  // Sizes of a codeword format
  function automatic int format_cols(bit fmt);
    return fmt ? `PLS_COLS_2K : `PLS_COLS;
  endfunction

  function automatic int format_info_cols(bit fmt);
    return fmt ? `PLS_INFO_COLS_2K : `PLS_INFO_COLS;
  endfunction

  function automatic int format_layers(bit fmt);
    return fmt ? `PLS_LAYERS_2K : `PLS_LAYERS;
  endfunction

  function automatic int format_sched_len(bit fmt);
    return fmt ? PLS_SCHED_LEN_2K : PLS_SCHED_LEN;
  endfunction

  function automatic string format_name(bit fmt);
    return fmt ? "2K" : "4K";
  endfunction

  typedef bit [`PLS_BIN_W*MaxZ-1:0] bin_col_t;
  typedef bit [MaxZ-1:0] hd_col_t;

  // Life of one decode case, indexed by tag
  typedef enum int {
    CASE_IDLE,
    CASE_QUEUED,
    CASE_ISSUED,
    CASE_DONE,
    CASE_FREED,
    CASE_ABANDONED
  } case_state_t;

  typedef struct {
    int tag;
    int slot;
    bit soft_read;
    int set;
    bit [`PLS_LLR_TABLE_W-1:0] llr;
    int max_iter;
    int stall_iters;
    int offset;
    bit fmt;
  } request_t;

  // CHANNEL STORE
  bin_col_t channel_bins[Sources][Cols];
  int bank_column[2][BankCols];  // bank, address to global column
  bit column_read[Cols];  // set by the slot model during the active decode
  int source_owner[Sources];  // tag holding a slot or soft set, -1 when free

  // EXPECTED RESULTS
  hd_col_t expected_hd[Tags][Cols];
  int expected_layers[Tags];
  int expected_reason[Tags];
  int case_index[Tags];
  string case_label[Tags];
  case_state_t case_state[Tags];
  int case_source[Tags];
  bit case_fmt[Tags];
  bit case_mismatch[Tags];
  int hd_columns_checked[Tags];

  // MEASUREMENTS
  longint accept_cycle[Tags];
  longint done_cycle[Tags];
  int stall_cycles[Tags];

  // Timing rows of every finished decode, in completion order
  bit timing_fmt[$];
  int timing_layers[$];
  longint timing_cycles[$];
  longint timing_stalls[$];
  int timing_case[$];

  // TRAFFIC
  // Formats of the decodes a test submits: 4K only, 2K only, or drawn per decode
  typedef enum int {
    MIX_4K,
    MIX_2K,
    MIX_BOTH
  } format_mix_t;

  format_mix_t format_mix;
  request_t request_queue[$];
  int request_gap_max;  // idle cycles between requests
  int done_ready_percent;  // chance of m_done_ready per cycle
  int hold_min;  // cycles a result waits before the reader starts on it
  int hold_max;
  int read_gap_percent;  // chance of a bubble between hard-decision reads

  // SCOREBOARD
  int error_count;
  int decodes_compared;
  int decodes_exact;
  int abandoned_after_done;  // results dropped by a reset before the reader finished
  int overlap_starts;  // decodes accepted while the other half was held
  int hazard_total;
  int hazard_by_format[Formats];
  bit active_fmt;  // format of the decode accepted last
  int reader_columns;
  string test_name;
  int sim_seed;

  function automatic void report_error(string message);
    error_count++;
    if (error_count <= 40) $display("ERROR %s", message);
    else if (error_count == 41) $display("ERROR further errors not printed");
  endfunction

  function automatic string case_name(int tag);
    return $sformatf(
        "test %s seed %0d case %0d (%s, tag %0d)",
        test_name,
        sim_seed,
        case_index[tag],
        case_label[tag],
        tag
    );
  endfunction

  // A half was freed, so the reader has read every column it will read
  function automatic void case_freed(int tag);
    if (case_state[tag] != CASE_DONE) return;
    case_state[tag] = CASE_FREED;
    if (hd_columns_checked[tag] != format_cols(case_fmt[tag])) begin
      report_error($sformatf(
                   "%s: %0d of %0d columns checked",
                   case_name(
                       tag
                   ),
                   hd_columns_checked[tag],
                   format_cols(
                       case_fmt[tag]
                   )
                   ));
    end else if (!case_mismatch[tag]) begin
      decodes_exact++;
    end
  endfunction

  // SCHEDULE
  int pairs_of_layer[Formats][Layers];

  // Pairs that phase 1 issues for the first `layers` layers of a decode
  function automatic longint schedule_pairs(bit fmt, int layers);
    longint total = longint'(layers / format_layers(fmt)) * longint'(format_sched_len(fmt));
    for (int layer = 0; layer < layers % format_layers(fmt); layer++)
    total += longint'(pairs_of_layer[fmt][layer]);
    return total;
  endfunction

  function automatic void build_tables();
    for (int col = 0; col < Cols; col++) begin
      bank_column[pls_col_bank(8'(col))][pls_col_addr(8'(col))] = col;
    end
    foreach (pairs_of_layer[fmt, layer]) pairs_of_layer[fmt][layer] = 0;
    for (int index = 0; index < PLS_SCHED_LEN; index++) begin
      pairs_of_layer[0][pls_sched_layer(9'(index))]++;
    end
    for (int index = 0; index < PLS_SCHED_LEN_2K; index++) begin
      pairs_of_layer[1][pls_sched_layer_2k(9'(index))]++;
    end
  endfunction

  function automatic void clear_state();
    foreach (source_owner[source]) source_owner[source] = -1;
    foreach (case_state[tag]) case_state[tag] = CASE_IDLE;
    foreach (column_read[col]) column_read[col] = 1'b0;
    request_queue.delete();
    error_count = 0;
    decodes_compared = 0;
    decodes_exact = 0;
    abandoned_after_done = 0;
    overlap_starts = 0;
    hazard_total = 0;
    foreach (hazard_by_format[fmt]) hazard_by_format[fmt] = 0;
    active_fmt = 1'b0;
    format_mix = MIX_4K;
    reader_columns = 0;
    request_gap_max = 0;
    done_ready_percent = 100;
    hold_min = 0;
    hold_max = 0;
    read_gap_percent = 0;
  endfunction

endpackage

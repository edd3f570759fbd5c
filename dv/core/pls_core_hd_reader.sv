`include "pls_defs.vh"

module pls_core_hd_reader #(
    parameter int Z = 256
) (
    input logic clk,
    input logic rst_n,

    input logic                     done_valid,
    input logic                     done_ready,
    input logic [   `PLS_TAG_W-1:0] done_tag,
    input logic                     done_half,
    input logic [`PLS_REASON_W-1:0] done_reason,

    output logic                  chk_rd_en,
    output logic                  chk_rd_half,
    output logic [`PLS_COL_W-1:0] chk_rd_col,
    input  logic [         Z-1:0] chk_rd_data,

    output logic                  out_rd_en,
    output logic                  out_rd_half,
    output logic [`PLS_COL_W-1:0] out_rd_col,
    input  logic [         Z-1:0] out_rd_data,

    output logic [1:0] hd_free
);

  import pls_core_tb_pkg::*;

  localparam int Lat = `PLS_HD_RD_LAT;

  typedef struct {
    int tag;
    int half;
    int reason;
  } result_t;

  typedef struct {
    int half;
    int tag;
    longint due;
  } free_t;

  // Engine state: check reads every column of the format, output the released ones
  typedef struct {
    bit      busy;
    result_t item;
    int      wait_cycles;
    int      next_col;
    int      pending;
  } engine_t;

  result_t check_queue   [  $];
  result_t output_queue  [  $];
  free_t   free_list     [  $];
  engine_t check_engine;
  engine_t output_engine;
  longint  cycle;

  // COMPARE PIPELINES
  bit      check_pipe_en [Lat];
  int      check_pipe_tag[Lat];
  int      check_pipe_col[Lat];
  bit      out_pipe_en   [Lat];
  int      out_pipe_tag  [Lat];
  int      out_pipe_col  [Lat];

  function automatic void compare(string port, int tag, int col, logic [Z-1:0] data);
    logic [Z-1:0] expected;
    logic [Z-1:0] diff;
    int bits;
    int first;
    expected = expected_hd[tag][col][Z-1:0];
    diff = data ^ expected;
    if ($isunknown(data)) begin
      report_error($sformatf(
                   "%s: %s read of column %0d returned unknown bits", case_name(tag), port, col));
      case_mismatch[tag] = 1'b1;
      return;
    end
    if (diff == '0) return;
    bits  = $countones(diff);
    first = 0;
    while (!diff[first]) first++;
    if (!case_mismatch[tag] || error_count < 10) begin
      report_error($sformatf(
                   "%s: hard decisions differ on %s port, column %0d, %0d bits, first bit %0d model %0d core %0d",
                   case_name(
                       tag
                   ),
                   port,
                   col,
                   bits,
                   first,
                   expected[first],
                   data[first]
                   ));
    end else begin
      error_count++;
    end
    case_mismatch[tag] = 1'b1;
  endfunction

  function automatic void schedule_free(result_t item, int delay);
    free_t entry;
    entry.half = item.half;
    entry.tag  = item.tag;
    entry.due  = cycle + longint'(delay);
    free_list.push_back(entry);
  endfunction

  function automatic bit take_bubble();
    return read_gap_percent != 0 && $urandom_range(99) < read_gap_percent;
  endfunction

  always @(posedge clk) begin
    logic [1:0] free_now;
    if (!rst_n) begin
      check_queue.delete();
      output_queue.delete();
      free_list.delete();
      check_engine.busy  = 1'b0;
      output_engine.busy = 1'b0;
      chk_rd_en <= 1'b0;
      out_rd_en <= 1'b0;
      hd_free   <= 2'b00;
      for (int stage = 0; stage < Lat; stage++) begin
        check_pipe_en[stage] = 1'b0;
        out_pipe_en[stage]   = 1'b0;
      end
      cycle = 0;
    end else begin
      cycle++;

      // COMPARE
      if (check_pipe_en[Lat-1]) begin
        compare("check", check_pipe_tag[Lat-1], check_pipe_col[Lat-1], chk_rd_data);
        hd_columns_checked[check_pipe_tag[Lat-1]]++;
        reader_columns++;
        check_engine.pending--;
      end
      if (out_pipe_en[Lat-1]) begin
        compare("output", out_pipe_tag[Lat-1], out_pipe_col[Lat-1], out_rd_data);
        reader_columns++;
        output_engine.pending--;
      end
      for (int stage = Lat - 1; stage > 0; stage--) begin
        check_pipe_en[stage] = check_pipe_en[stage-1];
        check_pipe_tag[stage] = check_pipe_tag[stage-1];
        check_pipe_col[stage] = check_pipe_col[stage-1];
        out_pipe_en[stage] = out_pipe_en[stage-1];
        out_pipe_tag[stage] = out_pipe_tag[stage-1];
        out_pipe_col[stage] = out_pipe_col[stage-1];
      end
      check_pipe_en[0] = chk_rd_en;
      check_pipe_tag[0] = check_engine.item.tag;
      check_pipe_col[0] = int'(chk_rd_col);
      out_pipe_en[0] = out_rd_en;
      out_pipe_tag[0] = output_engine.item.tag;
      out_pipe_col[0] = int'(out_rd_col);

      // RESULTS
      if (done_valid && done_ready) begin
        result_t item;
        item.tag = int'(done_tag);
        item.half = int'(done_half);
        item.reason = int'(done_reason);
        check_queue.push_back(item);
      end

      // CHECK ENGINE
      chk_rd_en <= 1'b0;
      if (!check_engine.busy) begin
        if (check_queue.size() != 0) begin
          check_engine.item = check_queue.pop_front();
          check_engine.busy = 1'b1;
          check_engine.wait_cycles = hold_max <= hold_min ? hold_min :
              $urandom_range(hold_max, hold_min);
          check_engine.next_col = 0;
          check_engine.pending = 0;
        end
      end else if (check_engine.wait_cycles > 0) begin
        check_engine.wait_cycles--;
      end else if (check_engine.next_col < format_cols(case_fmt[check_engine.item.tag])) begin
        if (!take_bubble()) begin
          chk_rd_en   <= 1'b1;
          chk_rd_half <= check_engine.item.half[0];
          chk_rd_col  <= `PLS_COL_W'(check_engine.next_col);
          check_engine.next_col++;
          check_engine.pending++;
        end
      end else if (check_engine.pending == 0) begin
        if (check_engine.item.reason == int'(`PLS_STOP_CONVERGED)) begin
          output_queue.push_back(check_engine.item);
        end else begin
          schedule_free(check_engine.item, $urandom_range(3));
        end
        check_engine.busy = 1'b0;
      end

      // OUTPUT ENGINE
      out_rd_en <= 1'b0;
      if (!output_engine.busy) begin
        if (output_queue.size() != 0) begin
          output_engine.item = output_queue.pop_front();
          output_engine.busy = 1'b1;
          output_engine.wait_cycles = 0;
          output_engine.next_col = 0;
          output_engine.pending = 0;
        end
      end else if (output_engine.next_col < format_info_cols(
              case_fmt[output_engine.item.tag]
          )) begin
        if (!take_bubble()) begin
          out_rd_en   <= 1'b1;
          out_rd_half <= output_engine.item.half[0];
          out_rd_col  <= `PLS_COL_W'(output_engine.next_col);
          output_engine.next_col++;
          output_engine.pending++;
        end
      end else if (output_engine.pending == 0) begin
        schedule_free(output_engine.item, $urandom_range(3));
        output_engine.busy = 1'b0;
      end

      // FREE
      free_now = 2'b00;
      for (int index = free_list.size() - 1; index >= 0; index--) begin
        if (free_list[index].due <= cycle) begin
          free_now[free_list[index].half] = 1'b1;
          case_freed(free_list[index].tag);
          free_list.delete(index);
        end
      end
      hd_free <= free_now;
    end
  end

endmodule

// Scoreboard: reassembles decoded packets by TID and checks completions against the model.

`include "pls_defs.vh"

module pls_tb_scoreboard #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire block_reset,  // rst_n as the block registers it

    // DECODED DATA OUT
    input wire                  data_tvalid,
    input wire                  data_tready,
    input wire [         Z-1:0] data_tdata,
    input wire                  data_tlast,
    input wire [`PLS_TAG_W-1:0] data_tid,
    input wire [`PLS_TAG_W-1:0] data_tuser,

    // COMPLETIONS
    input wire                     cpl_valid,
    input wire                     cpl_ready,
    input wire [   `PLS_TAG_W-1:0] cpl_tag,
    input wire [`PLS_STATUS_W-1:0] cpl_status,
    input wire [  `PLS_STEP_W-1:0] cpl_step,
    input wire [ `PLS_READS_W-1:0] cpl_reads,
    input wire [ `PLS_FLIPS_W-1:0] cpl_flips
);

  import pls_tb_pkg::*;

  // The length of a tag's packet follows the format that its job was accepted in.
  function automatic int packet_beats(int tag);
    return fmt_info_cols(job_fmt.exists(tag) ? job_fmt[tag] : 0);
  endfunction

  // PACKETS BY TAG
  int         beats_seen[`PLS_TAGS];
  bit         data_done[`PLS_TAGS];
  longint     done_cycle[`PLS_TAGS];
  bit         data_bad[`PLS_TAGS];
  longint     opened_cycle[`PLS_TAGS];
  bit [255:0] expected_column;
  int         open_packets;
  int         decoded_open;
  int         bypass_open;
  int         newest_open;  // tag of the packet opened last, -1 for none
  bit         three_open;  // two bypass packets and a decoded packet open
  bit         bypass_over_bypass;  // a bypass packet opened while another was open
  longint     data_stalls;  // cycles with a data-out beat held back, since reset
  int         decoded_past_newer;  // decoded beats sent while a newer packet was open

  function automatic void clear();
    for (int tag = 0; tag < `PLS_TAGS; tag++) begin
      beats_seen[tag] = 0;
      data_done[tag] = 0;
      data_bad[tag] = 0;
    end
    open_packets = 0;
    decoded_open = 0;
    bypass_open = 0;
    newest_open = -1;
    data_stalls = 0;
  endfunction

  always @(posedge clk) begin
    if (!block_reset && data_tvalid && !data_tready) data_stalls++;
  end

  // A bypass packet takes the output from any open packet and the newest open packet goes
  // first, so at most two bypass packets and one decoded packet are open.
  always @(posedge clk) begin
    three_open <= !block_reset && bypass_open == 2 && decoded_open == 1;
  end

  c_fmt_three_open :
  cover property (@(posedge clk) three_open);
  c_fmt_bypass_over_bypass :
  cover property (@(posedge clk) bypass_over_bypass);

  initial clear();

  // DATA BEATS
  always @(posedge clk) begin
    if (block_reset) begin
      clear();
    end else if (data_tvalid && data_tready) begin
      int tag;
      tag = int'(data_tid);
      last_out_cycle = cycle;
      if (data_tuser != data_tid)
        error($sformatf("data beat with TID %0d and TUSER %0d", data_tid, data_tuser));

      if (!expected.exists(tag)) begin
        error($sformatf("data beat for tag %0d with no active job", tag));
      end else if (expected[tag].data_handle < 0) begin
        error($sformatf("data beat for tag %0d whose job must release nothing (%s)", tag,
                        status_name(expected[tag].status)));
      end

      bypass_over_bypass <= 1'b0;
      if (beats_seen[tag] == 0) begin
        open_packets++;
        opened_cycle[tag] = cycle;
        if (open_packets > most_open_packets) most_open_packets = open_packets;
        if (expected.exists(tag) && expected[tag].bypass) begin
          if (bypass_open > 0) begin
            bypass_over_bypass <= 1'b1;
            fmt_cases[FMT_CASE_BYPASS_OVER_BYPASS]++;
          end
          bypass_open++;
          if (decoded_open > 0) bypass_preemptions++;
          if (last_in_cycle.exists(tag) && measure_latency) begin
            int latency;
            latency = int'(cycle - last_in_cycle[tag]);
            latency_count++;
            if (latency > latency_max) latency_max = latency;
          end
        end else begin
          decoded_open++;
        end
        if (bypass_open > 2 || decoded_open > 1)
          error($sformatf("%0d bypass and %0d decoded output packets open at once", bypass_open,
                          decoded_open));
        if (bypass_open == 2 && decoded_open == 1) fmt_cases[FMT_CASE_THREE_OPEN]++;
      end else if (newest_open >= 0 && newest_open != tag && beats_seen[newest_open] > 0) begin
        // A decoded packet may run to its TLAST past a newer bypass packet only where data out
        // held a bypass packet back.
        if ((expected.exists(tag) && expected[tag].bypass) || data_stalls == 0)
          error($sformatf("beat of tag %0d while the newer packet of tag %0d is open", tag,
                          newest_open));
        else decoded_past_newer++;
      end
      if (beats_seen[tag] == 0) newest_open = tag;

      if (data_done[tag]) error($sformatf("second packet for tag %0d", tag));
      if (beats_seen[tag] < packet_beats(tag) && expected.exists(tag) &&
          expected[tag].data_handle >= 0) begin
        void'(pls_cw_get_col(expected[tag].data_handle, beats_seen[tag], expected_column));
        if (data_tdata !== expected_column[Z-1:0]) begin
          if (!data_bad[tag])
            error($sformatf("tag %0d beat %0d differs from the model: %0d bits", tag,
                            beats_seen[tag], $countones(data_tdata ^ expected_column[Z-1:0])));
          data_bad[tag] = 1;
        end
      end

      if (data_tlast != (beats_seen[tag] == packet_beats(tag) - 1))
        error($sformatf("tag %0d (%s) TLAST %0b on beat %0d", tag,
                        fmt_name(job_fmt.exists(tag) ? job_fmt[tag] : 0), data_tlast,
                        beats_seen[tag]));
      beats_seen[tag]++;
      if (data_tlast || beats_seen[tag] == packet_beats(tag)) begin
        data_done[tag] = 1;
        done_cycle[tag] = cycle;
        open_packets--;
        packets_out++;
        user_bytes_out += (job_fmt.exists(tag) && job_fmt[tag] != 0) ? 2048 : 4096;
        // the packet opened before this one is the newest open one again
        if (newest_open == tag) begin
          newest_open = -1;
          for (int other = 0; other < `PLS_TAGS; other++)
            if (other != tag && beats_seen[other] > 0 &&
                (newest_open < 0 || opened_cycle[other] > opened_cycle[newest_open]))
              newest_open = other;
        end
        if (expected.exists(tag) && expected[tag].bypass) bypass_open--;
        if (!(expected.exists(tag) && expected[tag].bypass)) begin
          decoded_open--;
          if (int'(cycle - opened_cycle[tag]) > decoded_packet_longest)
            decoded_packet_longest = int'(cycle - opened_cycle[tag]);
        end
        beats_seen[tag] = 0;
      end
    end
  end

  // COMPLETIONS
  always @(posedge clk) begin
    if (!block_reset && cpl_valid && cpl_ready) begin
      int tag;
      expect_t want;
      tag = int'(cpl_tag);
      if (trace)
        $display("TRACE %0d completion tag %0d status %s step %0d reads %0d flips %0d", cycle, tag,
                 status_name(int'(cpl_status)), cpl_step, cpl_reads, cpl_flips);
      last_cpl_cycle[tag] = cycle;
      last_status[tag] = int'(cpl_status);
      status_count[cpl_status]++;
      if (!expected.exists(tag)) begin
        error($sformatf("completion for tag %0d with no active job", tag));
      end else begin
        want = expected[tag];
        // a setting written inside its sampling window may give either completion
        if (expected_alt.exists(tag)) begin
          expect_t alt;
          bit primary_fits;
          bit alt_fits;
          alt = expected_alt[tag];
          primary_fits = int'(cpl_status) == want.status && int'(cpl_reads) == want.reads &&
              int'(cpl_step) == want.step;
          alt_fits = int'(cpl_status) == alt.status && int'(cpl_reads) == alt.reads &&
              int'(cpl_step) == alt.step;
          outcome_alt[tag] = !primary_fits && alt_fits;
          if (outcome_alt[tag]) begin
            if (alt.data_handle < 0 && (beats_seen[tag] > 0 || data_done[tag]))
              error($sformatf("tag %0d released data and completed %s", tag,
                              status_name(alt.status)));
            if (want.owned && want.data_handle >= 0) pls_cw_free(want.data_handle);
            want = alt;
          end else if (alt.owned && alt.data_handle >= 0) begin
            pls_cw_free(alt.data_handle);
          end
          expected_alt.delete(tag);
        end
        // a read whose timeout and packet lookup fall within a few cycles may end either way
        if (want.alt_read_error && want.status != PLS_STATUS_READ_ERROR &&
            int'(cpl_status) == PLS_STATUS_READ_ERROR) begin
          if (beats_seen[tag] > 0 || data_done[tag])
            error($sformatf("tag %0d released data and completed READ_ERROR", tag));
          if (want.owned && want.data_handle >= 0) pls_cw_free(want.data_handle);
          want.status = PLS_STATUS_READ_ERROR;
          want.data_handle = -1;
          want.check_details = 0;
          want.check_bf = 0;
        end
        if (int'(cpl_status) != want.status)
          error($sformatf({"tag %0d die %0d status %s, model %s (block reads %0d flips %0d; ",
                           "model weight %0d layers %0d stop %0d flips %0d)"}, tag, want.die,
                          status_name(int'(cpl_status)), status_name(want.status), cpl_reads,
                          cpl_flips, want.weight, want.layers, want.stop_reason, want.flips));
        else if (want.check_reads && int'(cpl_reads) != want.reads)
          error($sformatf("tag %0d reads %0d, model %0d", tag, cpl_reads, want.reads));
        if (int'(cpl_status) == want.status && want.check_step && !want.check_details &&
            int'(cpl_step) != want.step)
          error($sformatf("tag %0d %s at step %0d, model step %0d", tag,
                          status_name(int'(cpl_status)), cpl_step, want.step));
        if (int'(cpl_status) == want.status && want.check_details) begin
          if (int'(cpl_step) != want.step)
            error($sformatf("tag %0d final step %0d, model %0d", tag, cpl_step, want.step));
          if (int'(cpl_flips) != want.flips)
            error($sformatf("tag %0d corrected bits %0d, model %0d", tag, cpl_flips, want.flips));
        end
        // every BF result and verdict of the job, in order, against the model's decodes
        if (bf_observed && want.check_bf && int'(cpl_status) == want.status) begin
          string seen;
          seen = bf_trail_seen.exists(tag) ? bf_trail_seen[tag] : "";
          if (seen != want.bf_trail)
            error($sformatf("tag %0d BF results \"%s\", model \"%s\"", tag, seen, want.bf_trail));
          else if (want.bf_trail != "") bf_trail_checked++;
        end
        bf_trail_done[tag] = bf_trail_seen.exists(tag) ? bf_trail_seen[tag] : "";
        bf_trail_seen.delete(tag);
        if (reads_by_tag.exists(tag) && int'(cpl_reads) != reads_by_tag[tag])
          error($sformatf("tag %0d reports %0d reads, %0d seen at the port", tag, cpl_reads,
                          reads_by_tag[tag]));
        if (want.data_handle >= 0 && !(data_done[tag] && done_cycle[tag] < cycle))
          error($sformatf("tag %0d completed before the cycle after its last data beat", tag));
        if (want.data_handle >= 0 && want.owned) pls_cw_free(want.data_handle);
        if (want.page_key >= 0 && page_handle.exists(want.page_key)) begin
          pls_cw_free(page_handle[want.page_key]);
          page_handle.delete(want.page_key);
        end
        if (walk_entries.exists(tag) && walk_entries[tag].size() > 0)
          error($sformatf("tag %0d completed with %0d reads of the model's walk not issued", tag,
                          walk_entries[tag].size()));
        walk_entries.delete(tag);
        if (ladder_reads.exists(tag) && ladder_reads[tag].size() > 0 &&
            int'(cpl_status) == want.status)
          error($sformatf("tag %0d completed with %0d reads of the model's ladder not issued", tag,
                          ladder_reads[tag].size()));
        ladder_reads.delete(tag);
        if (die_active[want.die] > 0) die_active[want.die]--;
        if (job_fmt.exists(tag)) completions_by_fmt[job_fmt[tag]][int'(cpl_status)]++;
        job_fmt.delete(tag);
        if (job_mode.exists(tag)) begin
          completions_by_mode[job_mode[tag]][int'(cpl_status)]++;
          if (die_mode_active[2 * want.die + job_mode[tag]] > 0)
            die_mode_active[2 * want.die + job_mode[tag]]--;
        end else begin
          error($sformatf("completion for tag %0d with no mode taken at its descriptor", tag));
        end
        job_mode.delete(tag);
        expected.delete(tag);
        tag_in_use[tag] = 0;
        jobs_completed++;
      end
      data_done[tag] = 0;
      data_bad[tag] = 0;
    end
  end

endmodule

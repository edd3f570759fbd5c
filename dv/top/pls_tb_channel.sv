// Channel sequencer model: eight channels of four dies, whole sense packets.

`include "pls_defs.vh"

module pls_tb_channel #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire quiet,  // reset with the block

    // READ REQUESTS
    input  wire                      s_rd_valid,
    output reg                       s_rd_ready,
    input  wire [   `PLS_RID_W-1:0]  s_rd_id,
    input  wire [   `PLS_DIE_W-1:0]  s_rd_die,
    input  wire [ `PLS_BLOCK_W-1:0]  s_rd_block,
    input  wire [  `PLS_PAGE_W-1:0]  s_rd_page,
    input  wire [    `PLS_CW_W-1:0]  s_rd_cw,
    input  wire                      s_rd_soft,
    input  wire [`PLS_OFFSET_W-1:0]  s_rd_soft_delta,
    input  wire [`PLS_OFFSETS_W-1:0] s_rd_offsets,
    input  wire                      s_rd_mode,
    input  wire                      s_rd_fmt,

    // SENSE DATA
    output reg                          m_sense_tvalid,
    input  wire                         m_sense_tready,
    output reg  [                Z-1:0] m_sense_tdata,
    output reg                          m_sense_tlast,
    output reg  [`PLS_SENSE_USER_W-1:0] m_sense_tuser
);

  import pls_tb_pkg::*;

  localparam int CHANNELS = 8;

  // PENDING PACKETS
  typedef struct {
    read_t  read;
    int     sense;
    int     length;
    int     sense_sent;  // value placed in TUSER
    longint due;
    bit     stray;
    bit     misnumbered;  // fails its read, so it is not one of the packets due
    int     stall_at;  // beat before which TVALID drops, -1 for none
    int     stall_left;
  } packet_t;


  packet_t pending[$];
  longint  channel_free[CHANNELS];

  // PACKET IN FLIGHT
  packet_t current;
  bit      sending;
  int      beat;
  int      gap;
  int      scratch;
  int      source;
  bit [255:0] column;

  // The columns of the source, so that beats past them repeat its last column
  int source_cols;
  int scratch_2k;

  function automatic int data_source(packet_t packet);
    longint key;
    int handle;
    source_cols = fmt_cols(packet.read.fmt);
    if (packet.stray) begin
      source_cols = `PLS_COLS;
      return scratch;
    end
    if (use_nand) begin
      handle = (packet.read.fmt != 0) ? scratch_2k : scratch;
      void'(nand_read(handle, packet.read, packet.sense));
      return handle;
    end
    key = location_key(packet.read.die, packet.read.block, packet.read.page, packet.read.cw);
    if (!page_handle.exists(key)) begin
      error($sformatf("read of an unwritten page die %0d block %0d page %0d cw %0d",
                      packet.read.die, packet.read.block, packet.read.page, packet.read.cw));
      source_cols = `PLS_COLS;
      void'(pls_cw_zero(scratch));
      return scratch;
    end
    if (page_fmt.exists(key) && page_fmt[key] != int'(packet.read.fmt))
      error($sformatf("read id %0d in format %s of a page stored in format %s", packet.read.rid,
                      fmt_name(packet.read.fmt), fmt_name(page_fmt[key])));
    if (page_fmt.exists(key)) source_cols = fmt_cols(page_fmt[key]);
    return page_handle[key];
  endfunction

  function automatic void queue_read(read_t read);
    packet_t packet;
    int channel;
    int fault;
    int senses;
    int tag;
    int fault_at;
    int wrong_sense;
    int due;
    int beats;
    longint start;
    channel = read.die % CHANNELS;
    tag = int'(read.rid[`PLS_TAG_W-1:0]);
    fault = FAULT_NONE;
    fault_at = -1;
    wrong_sense = 1;
    if (fault_plan.exists(tag) && (!fault_die.exists(tag) || fault_die[tag] == read.die) &&
        (!fault_soft.exists(tag) || read.is_soft)) begin
      fault = fault_plan[tag];
      fault_plan.delete(tag);
      if (fault_sense.exists(tag)) fault_at = fault_sense[tag];
      if (fault_sense_value.exists(tag)) wrong_sense = fault_sense_value[tag];
      fault_sense.delete(tag);
      fault_sense_value.delete(tag);
      fault_die.delete(tag);
      fault_soft.delete(tag);
    end
    start = (channel_free[channel] > cycle) ? channel_free[channel] : cycle;
    channel_free[channel] = start + longint'($urandom_range(tr_max, tr_min));
    senses = read.is_soft ? PLS_MODEL_SENSES : 1;
    // the sense that carries the fault, by default the first or, for a length fault, the last
    if (fault_at < 0 || fault_at >= senses)
      fault_at = (fault == FAULT_SHORT || fault == FAULT_LONG || fault == FAULT_OTHER_LENGTH) ?
          senses - 1 : 0;
    // packets that reach or never reach the port after the read has failed
    due = 0;
    if (fault == FAULT_LOST || fault == FAULT_STALL) due = senses - fault_at;
    if (fault == FAULT_LATE) due = senses;
    if (fault == FAULT_SENSE_LATE) due = 1;
    if (fault == FAULT_SHORT || fault == FAULT_LONG || fault == FAULT_SENSE ||
        fault == FAULT_OTHER_LENGTH)
      due = senses - 1 - fault_at;
    if (due > 0) begin
      if (!due_by_rid.exists(int'(read.rid))) due_by_rid[int'(read.rid)] = 0;
      due_by_rid[int'(read.rid)] += due;
    end
    if (fault == FAULT_LOST) begin
      packets_dropped_by_plan += senses - fault_at;
      senses = fault_at;
    end
    beats = fmt_cols(read.fmt);
    for (int sense = 0; sense < senses; sense++) begin
      packet.read = read;
      packet.sense = sense;
      packet.sense_sent = sense;
      packet.length = beats;
      packet.due = channel_free[channel];
      packet.stray = 0;
      packet.misnumbered = 0;
      packet.stall_at = -1;
      packet.stall_left = 0;
      if (fault == FAULT_LATE || fault == FAULT_SLOW) packet.due = packet.due + longint'(fault_delay[tag]);
      if (fault == FAULT_SHORT && sense == fault_at) packet.length = beats - 1;
      if (fault == FAULT_LONG && sense == fault_at) packet.length = beats + 1;
      if (fault == FAULT_OTHER_LENGTH && sense == fault_at) begin
        packet.length = fmt_cols(!read.fmt);
        fmt_cases[(read.fmt != 0) ? FMT_CASE_LONG_FOR_2K : FMT_CASE_SHORT_FOR_4K]++;
      end
      if (fault == FAULT_STALL && sense == fault_at) begin
        packet.stall_at = beats / 2;
        packet.stall_left = fault_delay[tag];
      end
      if ((fault == FAULT_SENSE || fault == FAULT_SENSE_LATE) && sense == fault_at) begin
        packet.sense_sent = (fault == FAULT_SENSE) ? wrong_sense : 1;
        packet.misnumbered = 1;
      end
      pending.push_back(packet);
      if (fault == FAULT_SENSE_LATE && sense == 0) begin
        packet.sense_sent = 0;
        packet.misnumbered = 0;
        packet.due = packet.due + longint'(fault_delay[tag]);
        pending.push_back(packet);
      end
      if (fault == FAULT_DUPLICATE) begin
        packet.due = packet.due + ((fault_delay[tag] > 0) ? longint'(fault_delay[tag]) : 2000);
        pending.push_back(packet);
      end
    end
  endfunction

  // A walk read must carry the offsets of the entry that the model read at this point of
  // its ladder, in the job's block class and mode.
  function automatic void check_walk_read(int tag, read_t read);
    int entry;
    int mode;
    bit [`PLS_OFFSETS_W-1:0] want;
    if (walk_entries[tag].size() == 0) begin
      error($sformatf("tag %0d read %0d is past the end of the model's walk", tag,
                      reads_by_tag[tag]));
      return;
    end
    entry = walk_entries[tag].pop_front();
    mode = job_mode.exists(tag) ? job_mode[tag] : 0;
    want = offsets_in_mode(cfg_retry_offsets[walk_class[tag]][entry], mode);
    if (read.offsets != want)
      error($sformatf("tag %0d read %0d offsets 0x%030h, model entry %0d of class %0d has 0x%030h",
                      tag, reads_by_tag[tag], read.offsets, entry, walk_class[tag], want));
  endfunction

  // A read of the model's ladder must be of the die, kind, entry and mode that the model read
  // at this point, in the job's block class, and a soft read must carry the step that the model
  // read with, SOFT_DELTA for a TLC job and SOFT_DELTA_QLC for a QLC job.
  function automatic void check_ladder_read(int tag, read_t read);
    ladder_read_t want;
    bit [`PLS_OFFSETS_W-1:0] offsets;
    if (ladder_reads[tag].size() == 0) begin
      error($sformatf("tag %0d read %0d (die %0d soft %0b) is past the end of the model's ladder",
                      tag, reads_by_tag[tag], read.die, read.is_soft));
      return;
    end
    want = ladder_reads[tag].pop_front();
    offsets = offsets_in_mode(cfg_retry_offsets[want.block_class][want.entry], want.mode);
    if (read.die != want.die || read.is_soft != (want.kind == PLS_READ_SOFT) ||
        read.offsets != offsets || int'(read.mode) != want.mode || int'(read.fmt) != want.fmt ||
        read.cw != want.cw)
      error($sformatf({"tag %0d read %0d die %0d soft %0b mode %0d format %0d cw %0d offsets 0x%030h, ",
                       "model die %0d soft %0b mode %0d format %0d cw %0d entry %0d offsets 0x%030h"},
                      tag, reads_by_tag[tag], read.die, read.is_soft, read.mode, read.fmt, read.cw,
                      read.offsets, want.die, want.kind == PLS_READ_SOFT, want.mode, want.fmt,
                      want.cw, want.entry, offsets));
    if (read.is_soft && int'(read.soft_delta) != (want.mode ? cfg_soft_delta_qlc : cfg_soft_delta))
      error($sformatf("tag %0d soft read in mode %0d with step %0d, the model read with %s %0d", tag,
                      want.mode, read.soft_delta, want.mode ? "SOFT_DELTA_QLC" : "SOFT_DELTA",
                      want.mode ? cfg_soft_delta_qlc : cfg_soft_delta));
  endfunction

  // Every soft request carries the step of its own mode as the block held it in cycle R-2.
  function automatic void check_soft_step(int tag, read_t read);
    int want;
    want = soft_step_at(int'(read.mode), read.rose);
    soft_steps_checked[read.mode]++;
    if (int'(read.soft_delta) != want)
      error($sformatf("tag %0d soft read in mode %0d raised at %0d carries step %0d, %s sampled in cycle %0d is %0d",
                      tag, read.mode, read.rose, read.soft_delta,
                      read.mode ? "SOFT_DELTA_QLC" : "SOFT_DELTA", read.rose - 2, want));
  endfunction

  // The request must name the job's page, or with rebuild the same page of a member die. With
  // the soft step off it is a hard read. Without the retry walk it is at the sticky entry,
  // whose offsets read as zero after reset.
  function automatic void check_request(read_t read);
    int tag;
    int bound;
    int dies;
    bit member;
    tag = int'(read.rid[`PLS_TAG_W-1:0]);
    if (!expected.exists(tag)) begin
      error($sformatf("read request for tag %0d with no active job", tag));
      return;
    end
    member = cfg_rebuild_en && read.die != expected[tag].die && cfg_stripe_mask[read.die] &&
        location_key(expected[tag].die, read.block, read.page, read.cw) == expected[tag].location;
    if (location_key(read.die, read.block, read.page, read.cw) != expected[tag].location && !member)
      error($sformatf("tag %0d read die %0d block %0d page %0d cw %0d, not its job's page", tag,
                      read.die, read.block, read.page, read.cw));
    if (read.is_soft && !cfg_soft_en) error($sformatf("tag %0d soft read with the soft step off", tag));
    if (!read.is_soft && read.soft_delta != '0)
      error($sformatf("tag %0d hard read with SOFT_DELTA %0d", tag, read.soft_delta));
    if (read.is_soft) check_soft_step(tag, read);
    if (!use_nand && read.offsets != '0)
      error($sformatf("tag %0d read offsets 0x%0h, expected zero", tag, read.offsets));
    // every read of a job carries the format taken at its descriptor handshake, and a rebuild
    // member reads in its parent's format
    reads_by_fmt[read.fmt]++;
    if (!job_fmt.exists(tag))
      error($sformatf("tag %0d read with no format taken at a descriptor handshake", tag));
    else if (int'(read.fmt) != job_fmt[tag])
      error($sformatf("tag %0d read %0d (die %0d soft %0b) in format %s, the job was accepted in %s",
                      tag, reads_by_tag[tag] + 1, read.die, read.is_soft, fmt_name(read.fmt),
                      fmt_name(job_fmt[tag])));
    if (read.fmt && member) fmt_cases[FMT_CASE_MEMBER_READ]++;
    if (read.fmt && read.is_soft) fmt_cases[FMT_CASE_SOFT_READ]++;
    if (job_fmt.exists(tag) && job_fmt[tag] == 0 && read.cw > 3)
      error($sformatf("tag %0d 4 KiB read of codeword %0d", tag, read.cw));
    // every read of a job carries the mode taken at its descriptor handshake
    reads_by_mode[read.mode]++;
    if (!job_mode.exists(tag))
      error($sformatf("tag %0d read with no mode taken at a descriptor handshake", tag));
    else if (int'(read.mode) != job_mode[tag])
      error($sformatf("tag %0d read %0d (die %0d soft %0b) in mode %0d, the job was accepted in mode %0d",
                      tag, reads_by_tag[tag] + 1, read.die, read.is_soft, read.mode, job_mode[tag]));
    if (due_by_rid.exists(int'(read.rid)) && due_by_rid[int'(read.rid)] > 0)
      error($sformatf("read ID %0d reused with %0d packets of its abandoned read still due",
                      read.rid, due_by_rid[int'(read.rid)]));
    reads_by_tag[tag]++;
    // the ladder's bound: the walk and the soft read at the job's die and at every member
    dies = cfg_rebuild_en ? $countones(cfg_stripe_mask) : 1;
    bound = (cfg_retry_limit + 1 + int'(cfg_soft_en)) * ((dies > 0) ? dies : 1);
    if (reads_by_tag[tag] > bound)
      error($sformatf("tag %0d has %0d reads, the ladder's bound is %0d with RETRY_LIMIT %0d",
                      tag, reads_by_tag[tag], bound, cfg_retry_limit));
    if (walk_entries.exists(tag)) check_walk_read(tag, read);
    if (ladder_reads.exists(tag)) check_ladder_read(tag, read);
  endfunction

  // Any packet that is due may go next, except a later sense of a read whose earlier
  // sense is still waiting, so packets of different reads are shuffled.
  function automatic int pick_packet();
    int candidates[$];
    for (int index = 0; index < pending.size(); index++) begin
      bit blocked;
      if (pending[index].due > cycle) continue;
      blocked = 0;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (pending[earlier].read.rid == pending[index].read.rid &&
            pending[earlier].sense < pending[index].sense && !pending[earlier].stray)
          blocked = 1;
      end
      if (!blocked) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    if (channel_in_order) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // Pending packets of one read become due now.
  function automatic void bring_forward(bit [`PLS_RID_W-1:0] rid);
    foreach (pending[index]) if (pending[index].read.rid == rid) pending[index].due = cycle;
  endfunction

  initial begin
    scratch = -1;
    scratch_2k = -1;
    sense_measure = 0;
  end

  // REQUESTS
  // A request is presented anew when m_rd_valid is high after a cycle in which it was low or
  // handshaken.
  bit     valid_before;
  bit     taken_before;
  longint rose_at;

  always @(posedge clk) begin
    if (quiet) begin
      s_rd_ready <= 1'b0;
      valid_before = 0;
      taken_before = 0;
    end else begin
      if (s_rd_valid && (!valid_before || taken_before)) rose_at = cycle;
      valid_before = s_rd_valid;
      taken_before = s_rd_valid && s_rd_ready;
      if (s_rd_valid && s_rd_ready) begin
        read_t read;
        read.rid = s_rd_id;
        read.die = int'(s_rd_die);
        read.block = int'(s_rd_block);
        read.page = int'(s_rd_page);
        read.cw = int'(s_rd_cw);
        read.is_soft = s_rd_soft;
        read.soft_delta = s_rd_soft_delta;
        read.offsets = s_rd_offsets;
        read.mode = s_rd_mode;
        read.fmt = s_rd_fmt;
        read.issued = cycle;
        read.rose = rose_at;
        read_log.push_back(read);
        check_request(read);
        if (trace)
          $display("TRACE %0d read id %0d tag %0d die %0d block %0d page %0d cw %0d soft %0b mode %0b fmt %0b",
                   cycle, s_rd_id, s_rd_id[`PLS_TAG_W-1:0], s_rd_die, s_rd_block, s_rd_page,
                   s_rd_cw, s_rd_soft, s_rd_mode, s_rd_fmt);
        reads_issued++;
        queue_read(read);
      end
      s_rd_ready <= ($urandom_range(99, 0) < rd_ready_pct);
    end
  end

  // SENSE STREAM
  always @(posedge clk) begin
    if (scratch < 0) scratch = pls_cw_alloc();
    if (scratch_2k < 0) scratch_2k = cw_alloc_fmt(1);
    if (quiet) begin
      // The sequencer is reset with the block, so nothing it held survives.
      pending.delete();
      due_by_rid.delete();
      stray_queue.delete();
      stray_length.delete();
      for (int channel = 0; channel < CHANNELS; channel++) channel_free[channel] = 0;
      sending = 0;
      gap = 0;
      m_sense_tvalid <= 1'b0;
      m_sense_tlast <= 1'b0;
      m_sense_tdata <= {Z{1'b0}};
      m_sense_tuser <= '0;
    end else begin
      if (sense_measure && m_sense_tvalid && !m_sense_tready && beat == 0) sense_first_wait++;
      if (m_sense_tvalid && m_sense_tready) begin
        if (beat == 0 && first_in_cycle < 0) first_in_cycle = cycle;
        if (sense_measure) begin
          sense_busy_cycles++;
          if (beat == 0 && sense_last_tlast >= 0) begin
            sense_gap_sum += cycle - sense_last_tlast;
            if (int'(cycle - sense_last_tlast) > sense_gap_max)
              sense_gap_max = int'(cycle - sense_last_tlast);
            sense_wait_sum += sense_first_wait;
            sense_gap_count++;
          end
          if (beat == 0) sense_first_wait = 0;
          if (m_sense_tlast) sense_last_tlast = cycle;
        end
        if (m_sense_tlast) begin
          if (!packets_by_length.exists(beat + 1)) packets_by_length[beat + 1] = 0;
          packets_by_length[beat + 1]++;
          sending = 0;
          if (!current.stray && !current.misnumbered &&
              due_by_rid.exists(int'(current.read.rid)) && due_by_rid[int'(current.read.rid)] > 0)
            due_by_rid[int'(current.read.rid)]--;
          packets_sent++;
          if (!current.stray && current.sense == 0)
            last_in_cycle[int'(current.read.rid[`PLS_TAG_W-1:0])] = cycle;
          gap = $urandom_range(gap_max, 0);
        end
        beat++;
      end

      if (!sending && gap > 0) begin
        gap--;
      end else if (!sending) begin
        int index;
        index = -1;
        if (stray_queue.size() > 0) begin
          current.stray = 1;
          current.misnumbered = 0;
          current.read.rid = stray_queue[0][`PLS_RID_W-1:0];
          current.sense = int'(stray_queue[0][`PLS_SENSE_USER_W-1:`PLS_RID_W]);
          current.sense_sent = current.sense;
          current.length = stray_length[0];
          current.stall_at = -1;
          current.stall_left = 0;
          void'(stray_queue.pop_front());
          void'(stray_length.pop_front());
          void'(pls_cw_random(scratch, 1));
          sending = 1;
        end else begin
          index = pick_packet();
          if (index >= 0) begin
            current = pending[index];
            pending.delete(index);
            sending = 1;
          end
        end
        if (sending) begin
          source = data_source(current);
          beat = 0;
          if (trace)
            $display("TRACE %0d packet id %0d sense %0d length %0d%s", cycle, current.read.rid,
                     current.sense_sent, current.length, current.stray ? " stray" : "");
        end
      end

      channel_idle = !sending && pending.size() == 0 && stray_queue.size() == 0;
      if (sending && beat == current.stall_at && current.stall_left > 0) begin
        current.stall_left--;
        m_sense_tvalid <= 1'b0;
        m_sense_tlast <= 1'b0;
      end else if (sending) begin
        void'(pls_cw_get_col(source, (beat < source_cols) ? beat : source_cols - 1, column));
        m_sense_tvalid <= 1'b1;
        m_sense_tdata <= column[Z-1:0];
        m_sense_tlast <= (beat == current.length - 1);
        m_sense_tuser <= {current.sense_sent[`PLS_SENSE_W-1:0], current.read.rid};
      end else begin
        m_sense_tvalid <= 1'b0;
        m_sense_tlast <= 1'b0;
      end
    end
  end

endmodule

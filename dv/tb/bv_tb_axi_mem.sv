// AXI4 subordinate model of the shared L2 with protocol checks on the manager side
module bv_tb_axi_mem
  import bv_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         axi_rst_n,
    input  logic         axi_arvalid,
    output logic         axi_arready,
    input  logic [  4:0] axi_arid,
    input  logic [ 55:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    input  logic [  2:0] axi_arsize,
    input  logic [  1:0] axi_arburst,
    input  logic [  3:0] axi_arcache,
    input  logic [  2:0] axi_arprot,
    output logic         axi_rvalid,
    input  logic         axi_rready,
    output logic [  4:0] axi_rid,
    output logic [255:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast,
    input  logic         axi_awvalid,
    output logic         axi_awready,
    input  logic [  0:0] axi_awid,
    input  logic [ 55:0] axi_awaddr,
    input  logic [  7:0] axi_awlen,
    input  logic [  2:0] axi_awsize,
    input  logic [  1:0] axi_awburst,
    input  logic [  3:0] axi_awcache,
    input  logic [  2:0] axi_awprot,
    input  logic         axi_wvalid,
    output logic         axi_wready,
    input  logic [255:0] axi_wdata,
    input  logic [ 31:0] axi_wstrb,
    input  logic         axi_wlast,
    output logic         axi_bvalid,
    input  logic         axi_bready,
    output logic [  0:0] axi_bid,
    output logic [  1:0] axi_bresp
);

  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned MAX_WRITES = 16;

  typedef struct {
    logic [4:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned next_beat;
    longint unsigned ready_cycle;
    logic [255:0] data[4];
    logic [1:0] resp[4];
    int log_index;
    int unsigned epoch;
  } read_t;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned beats_seen;
    logic [1:0] resp;
    int unsigned epoch;
  } write_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    logic last;
    int unsigned epoch;
  } wbeat_t;

  typedef struct {
    longint unsigned addr;
    logic [255:0] data;
    logic [31:0] strb;
  } commit_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned ready_cycle;
    commit_t beats[$];
    int unsigned epoch;
  } bresp_t;

  read_t reads_by_id[32][$];
  bit ar_waiting;
  longint unsigned ar_first_cycle;
  bit read_busy;
  int unsigned read_cur_id;
  write_t writes_addr[$];
  wbeat_t writes_data[$];
  commit_t write_pending[$];
  logic [1:0] write_pending_resp;
  bresp_t bresp_queue[$];
  int unsigned writes_outstanding;

  // Test hooks: write responses, and read data not yet started, wait while these are set
  bit hold_b;
  bit hold_r;

  // Test hooks: a read that covers one of these beats (physical address) is not answered,
  // and reads on ID 0 wait a random extra latency from this range
  bit hold_read_at[longint unsigned];
  int unsigned id0_delay_min;
  int unsigned id0_delay_max;
  // Test hooks: the number of AR, AW and W transfers still taken, or -1 for no limit. The
  // ready output falls in the cycle after the last one allowed.
  int ar_budget;
  int aw_budget;
  int w_budget;

  initial begin
    hold_b = 0;
    hold_r = 0;
    id0_delay_min = 0;
    id0_delay_max = 0;
    ar_budget = -1;
    aw_budget = -1;
    w_budget = -1;
  end

  function automatic bit read_held(read_t read);
    longint unsigned first = read.addr & ~longint'(BEAT_BYTES - 1);
    for (int k = 0; k < read.beats; k++)
    if (hold_read_at.exists(first + k * BEAT_BYTES)) return 1;
    return 0;
  endfunction

  // Unit resets. A request belongs to the unit's epoch in which its valid rose; one that
  // rose in reset or in the two cycles after it was queued before the reset. Requests of
  // a new epoch must wait until nothing of an older one is outstanding. After a reset only
  // the two beats already queued and the two that the trackers can take before the unit's
  // synchronized reset asserts may carry strobes into an old burst.
  int unsigned unit_epoch;
  int unsigned unit_high_cycles;
  int unsigned late_strobed_beats;
  int unsigned ar_epoch;
  int unsigned aw_epoch;
  bit aw_waiting;

  // Addresses queued before the last unit reset and taken after it: two a channel, and one
  // more at each of the two edges before the unit's synchronized reset asserts
  localparam int unsigned OLD_QUEUED_MAX = 4;
  int unsigned late_old_reads;
  int unsigned late_old_writes;

  initial begin
    unit_epoch = 0;
    unit_high_cycles = 0;
    late_strobed_beats = 0;
    late_old_reads = 0;
    late_old_writes = 0;
  end

  always @(negedge rst_n) begin
    unit_epoch++;
    late_strobed_beats = 0;
    late_old_reads = 0;
    late_old_writes = 0;
  end

  // A request that rises while a transaction of an older epoch is outstanding was queued
  // before the reset as well, since a new one would have to wait
  function automatic int unsigned request_epoch();
    return rst_n && unit_high_cycles > 2 && !old_outstanding() ? unit_epoch : unit_epoch - 1;
  endfunction

  function automatic bit old_outstanding();
    for (int i = 0; i < 32; i++)
    foreach (reads_by_id[i][k]) if (reads_by_id[i][k].epoch < unit_epoch) return 1;
    foreach (writes_addr[k]) if (writes_addr[k].epoch < unit_epoch) return 1;
    foreach (bresp_queue[k]) if (bresp_queue[k].epoch < unit_epoch) return 1;
    return 0;
  endfunction

  // What a bus reset took away: reads owed data, write bursts not fully taken, writes
  // owed their response, and addresses waiting at the ports. The tests work out the
  // outcome from this list.
  typedef struct {
    bit write;
    longint unsigned addr;
    int unsigned beats;
    int unsigned beats_done;
    bit at_port;
    bit sent;
  } lost_t;

  lost_t lost[$];
  int unsigned busy_bus_resets;
  bit in_bus_reset;

  initial begin
    busy_bus_resets = 0;
    in_bus_reset = 0;
  end

  function automatic void record_lost();
    int unsigned count = lost.size();
    for (int i = 0; i < 32; i++)
    foreach (reads_by_id[i][k])
    lost.push_back('{0, reads_by_id[i][k].addr, reads_by_id[i][k].beats,
                     reads_by_id[i][k].next_beat, 0, 0});
    foreach (writes_addr[k])
    lost.push_back('{1, writes_addr[k].addr, writes_addr[k].beats, writes_addr[k].beats_seen, 0, 0});
    foreach (bresp_queue[k])
    foreach (bresp_queue[k].beats[b])
    lost.push_back('{1, bresp_queue[k].beats[b].addr, 1, 1, 0, 1});
    // Write beats taken ahead of their address belong to no known block
    if (writes_data.size() != 0) begin
      int unsigned early_beats = writes_data.size();
      lost.push_back('{1, 0, 0, early_beats, 0, 0});
    end
    if (ar_hold === 1'b1) lost.push_back('{0, ar_addr_q, ar_len_q + 1, 0, 1, 0});
    if (aw_hold === 1'b1) lost.push_back('{1, aw_addr_q, aw_len_q + 1, 0, 1, 0});
    if (lost.size() != count) busy_bus_resets++;
  endfunction

  // Manager-side stability checks
  logic ar_hold, aw_hold, w_hold;
  logic [4:0] ar_id_q;
  logic [55:0] ar_addr_q, aw_addr_q;
  logic [7:0] ar_len_q, aw_len_q;
  logic [255:0] w_data_q;
  logic [31:0] w_strb_q;
  logic w_last_q;

  function automatic void check_burst(string channel, longint unsigned addr, int unsigned len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot, int unsigned block);
    longint unsigned last_byte;
    last_byte = (addr & ~longint'(BEAT_BYTES - 1)) + (len + 1) * BEAT_BYTES - 1;
    if (size != 3'd5) tb_error($sformatf("axi %s: size %0d, expected 5", channel, size));
    if (burst != BV_AXI_BURST_INCR_TB)
      tb_error($sformatf("axi %s: burst type %0d", channel, burst));
    if (cache != 4'b0011) tb_error($sformatf("axi %s: cache %b", channel, cache));
    if (prot != 3'b000) tb_error($sformatf("axi %s: prot %b", channel, prot));
    if ((addr >> 12) != (last_byte >> 12))
      tb_error($sformatf("axi %s: burst at %h len %0d crosses 4 KB", channel, addr, len));
    if (block != 0 && (addr / block) != (last_byte / block))
      tb_error($sformatf(
               "axi %s: burst at %h len %0d leaves its %0d-byte block", channel, addr, len, block));
  endfunction

  localparam logic [1:0] BV_AXI_BURST_INCR_TB = 2'd1;

  function automatic logic [255:0] read_beat(longint unsigned beat_addr);
    logic [255:0] data;
    for (int i = 0; i < BEAT_BYTES; i++) data[8*i+:8] = mem_read(beat_addr + i);
    return data;
  endfunction

  function automatic bit any_read_outstanding();
    for (int i = 0; i < 32; i++) if (reads_by_id[i].size() != 0) return 1;
    return 0;
  endfunction

  // Pair write addresses with data beats in order
  function automatic void match_writes();
    while (writes_addr.size() != 0 && writes_data.size() != 0) begin
      write_t write = writes_addr[0];
      wbeat_t beat = writes_data.pop_front();
      commit_t commit;
      longint unsigned beat_addr;
      beat_addr   = (write.addr & ~longint'(BEAT_BYTES - 1)) + write.beats_seen * BEAT_BYTES;
      commit.addr = beat_addr;
      commit.data = beat.data;
      commit.strb = beat.strb;
      for (int b = 0; b < BEAT_BYTES; b++)
      if (beat.strb[b])
        observed_writes.push_back('{beat_addr + b, beat.data[8*b+:8], write.epoch < unit_epoch});
      if (beat.strb != 0) begin
        if (w_first_cycle == 0) w_first_cycle = cycle;
        w_last_cycle = cycle;
        w_beats++;
      end
      if (write_error_beat.exists(beat_addr) && beat.strb != 0) begin
        write.resp = write_error_beat[beat_addr];
        write_error_beat.delete(beat_addr);
      end
      write_pending.push_back(commit);
      write.beats_seen++;
      if (beat.last != (write.beats_seen == write.beats))
        tb_error($sformatf(
                 "axi w: wlast %0d on beat %0d of %0d (burst at %h)",
                 beat.last,
                 write.beats_seen,
                 write.beats,
                 write.addr
                 ));
      if (beat.epoch < write.epoch)
        tb_error($sformatf(
                 "axi w: a beat taken before the unit reset went into the burst at %h issued after it",
                 write.addr
                 ));
      if (beat.epoch > write.epoch && beat.strb != 0) begin
        late_strobed_beats++;
        if (late_strobed_beats > 4)
          tb_error($sformatf(
                   "axi w: beat %0d of the burst at %h, issued before the unit reset, has strobes %h after it",
                   write.beats_seen,
                   write.addr,
                   beat.strb
                   ));
      end
      writes_addr[0] = write;
      if (write.beats_seen == write.beats) begin
        bresp_t response;
        response.resp = write.resp;
        response.epoch = write.epoch;
        response.ready_cycle = cycle + $urandom_range(b_lat_min, b_lat_max);
        response.beats = write_pending;
        write_pending.delete();
        bresp_queue.push_back(response);
        void'(writes_addr.pop_front());
      end
    end
  endfunction

  // Memory changes when the response is sent, so a read issued before an older write
  // is acknowledged sees the old bytes.
  function automatic void commit_write(bresp_t response);
    foreach (response.beats[i]) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (response.beats[i].strb[b]) begin
          if (response.resp == BV_AXI_RESP_OKAY_TB) begin
            mem_write(response.beats[i].addr + b, response.beats[i].data[8*b+:8]);
          end else begin
            excused_pa[response.beats[i].addr+b] = 1;
          end
        end
      end
    end
  endfunction

  localparam logic [1:0] BV_AXI_RESP_OKAY_TB = 2'd0;

  always @(posedge clk) unit_high_cycles = rst_n ? unit_high_cycles + 1 : 0;

  always @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      if (!in_bus_reset) record_lost();
      in_bus_reset = 1;
      aw_waiting = 0;
      axi_arready <= 1'b0;
      axi_rvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= '0;
      axi_rlast <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_bid <= '0;
      axi_bresp <= '0;
      ar_hold <= 1'b0;
      aw_hold <= 1'b0;
      w_hold <= 1'b0;
      for (int i = 0; i < 32; i++) reads_by_id[i].delete();
      read_busy = 0;
      ar_waiting = 0;
      writes_addr.delete();
      writes_data.delete();
      write_pending.delete();
      bresp_queue.delete();
      writes_outstanding = 0;
    end else begin
      in_bus_reset = 0;
      // Valid and payload stability on the manager side
      if (ar_hold && (!axi_arvalid || axi_arid != ar_id_q || axi_araddr != ar_addr_q ||
                      axi_arlen != ar_len_q))
        tb_error("axi ar: valid or payload changed before arready");
      if (aw_hold && (!axi_awvalid || axi_awaddr != aw_addr_q || axi_awlen != aw_len_q))
        tb_error("axi aw: valid or payload changed before awready");
      if (w_hold && (!axi_wvalid || axi_wdata != w_data_q || axi_wstrb != w_strb_q ||
                     axi_wlast != w_last_q))
        tb_error("axi w: valid or payload changed before wready");
      ar_hold <= axi_arvalid && !axi_arready;
      aw_hold <= axi_awvalid && !axi_awready;
      w_hold <= axi_wvalid && !axi_wready;
      ar_id_q <= axi_arid;
      ar_addr_q <= axi_araddr;
      ar_len_q <= axi_arlen;
      aw_addr_q <= axi_awaddr;
      aw_len_q <= axi_awlen;
      w_data_q <= axi_wdata;
      w_strb_q <= axi_wstrb;
      w_last_q <= axi_wlast;

      // Read address, logged with the cycle its valid rose
      if (axi_arvalid && !ar_waiting) begin
        ar_waiting = 1;
        ar_first_cycle = cycle;
        ar_epoch = request_epoch();
      end
      if (axi_arvalid && axi_arready) begin
        read_t read;
        longint unsigned base;
        ar_waiting = 0;
        // A read may start at any beat, so it has no block of its own
        check_burst("ar", axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot,
                    0);
        if (axi_arlen > 8'd3)
          tb_error($sformatf(
                   "axi ar: burst at %h of %0d beats, at most 4", axi_araddr, axi_arlen + 1));
        // ARID 0 carries the ordered stream, which may have several reads outstanding
        if (axi_arid != 0 && reads_by_id[axi_arid].size() != 0)
          tb_error($sformatf("axi ar: id %0d reused while a read is outstanding", axi_arid));
        if (axi_arid == 0 && reads_by_id[0].size() >= 32)
          tb_error("axi ar: more than 32 reads outstanding on id 0");
        read.id = axi_arid;
        read.addr = axi_araddr;
        read.beats = axi_arlen + 1;
        read.next_beat = 0;
        read.ready_cycle = cycle + $urandom_range(axi_lat_min, axi_lat_max);
        if (axi_arid == 0 && id0_delay_max != 0)
          read.ready_cycle += $urandom_range(id0_delay_min, id0_delay_max);
        base = axi_araddr & ~longint'(BEAT_BYTES - 1);
        for (int k = 0; k < 4; k++) begin
          read.data[k] = read_beat(base + k * BEAT_BYTES);
          read.resp[k] = BV_AXI_RESP_OKAY_TB;
          if (read_error_beat.exists(base + k * BEAT_BYTES) && k < read.beats) begin
            read.resp[k] = read_error_beat[base+k*BEAT_BYTES];
            read.data[k] = {8{32'hdead_beef}};
            read_error_beat.delete(base + k * BEAT_BYTES);
          end
        end
        read.log_index = -1;
        read.epoch = ar_epoch;
        if (read.epoch == unit_epoch && old_outstanding())
          tb_error($sformatf(
                   "axi ar: read at %h issued while a transaction from before the unit reset is outstanding",
                   axi_araddr
                   ));
        if (read.epoch < unit_epoch && ++late_old_reads > OLD_QUEUED_MAX)
          tb_error($sformatf(
                   "axi ar: read at %h is the %0d-th request from before the unit reset taken after it",
                   axi_araddr, late_old_reads));
        if (read_log_on) begin
          read.log_index = read_log.size();
          read_log.push_back('{axi_araddr, read.beats, ar_first_cycle, 0, axi_arid});
        end
        if (read.beats <= 4) reads_by_id[axi_arid].push_back(read);
        if (ar_budget > 0) ar_budget--;
      end
      axi_arready <= chance(ar_ready_pct) && ar_budget != 0;

      // Read data, whole bursts, any order between IDs
      if (axi_rvalid && axi_rready) begin
        automatic read_t read = reads_by_id[read_cur_id][0];
        if (r_first_cycle == 0) r_first_cycle = cycle;
        r_last_cycle = cycle;
        r_beats++;
        read.next_beat++;
        if (read.next_beat == read.beats) begin
          if (read.log_index >= 0) read_log[read.log_index].done_cycle = cycle;
          void'(reads_by_id[read_cur_id].pop_front());
          read_busy = 0;
        end else begin
          reads_by_id[read_cur_id][0] = read;
        end
        axi_rvalid <= 1'b0;
      end
      if (!axi_rvalid || axi_rready) begin
        if (!read_busy && !hold_r) begin
          automatic int unsigned candidates[$];
          for (int i = 0; i < 32; i++)
          if (reads_by_id[i].size() != 0 && reads_by_id[i][0].ready_cycle <= cycle &&
              (hold_read_at.size() == 0 || !read_held(reads_by_id[i][0])))
            candidates.push_back(i);
          if (candidates.size() != 0) begin
            read_cur_id = candidates[$urandom_range(0, candidates.size()-1)];
            read_busy   = 1;
          end
        end
        if (read_busy && !chance(r_stall_pct)) begin
          automatic read_t read = reads_by_id[read_cur_id][0];
          axi_rvalid <= 1'b1;
          axi_rid <= read.id;
          if (read_sample_late && read.resp[read.next_beat] == BV_AXI_RESP_OKAY_TB)
            axi_rdata <= read_beat((read.addr & ~longint'(BEAT_BYTES - 1)) +
                                   read.next_beat * BEAT_BYTES);
          else axi_rdata <= read.data[read.next_beat];
          axi_rresp <= read.resp[read.next_beat];
          axi_rlast <= (read.next_beat + 1 == read.beats);
        end else begin
          axi_rvalid <= 1'b0;
        end
      end

      // Write address and data
      if (axi_awvalid && !aw_waiting) begin
        aw_waiting = 1;
        aw_epoch   = request_epoch();
      end
      if (axi_awvalid && axi_awready) begin
        write_t write;
        aw_waiting = 0;
        if (aw_epoch == unit_epoch && old_outstanding())
          tb_error($sformatf(
                   "axi aw: write at %h issued while a transaction from before the unit reset is outstanding",
                   axi_awaddr
                   ));
        if (aw_epoch < unit_epoch && ++late_old_writes > OLD_QUEUED_MAX)
          tb_error($sformatf(
                   "axi aw: write at %h is the %0d-th request from before the unit reset taken after it",
                   axi_awaddr, late_old_writes));
        check_burst("aw", axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot,
                    256);
        if (axi_awid != 0) tb_error($sformatf("axi aw: id %0d, expected 0", axi_awid));
        writes_outstanding++;
        if (writes_outstanding > MAX_WRITES)
          tb_error($sformatf("axi aw: %0d writes outstanding", writes_outstanding));
        write.addr = axi_awaddr;
        write.beats = axi_awlen + 1;
        write.beats_seen = 0;
        write.resp = BV_AXI_RESP_OKAY_TB;
        write.epoch = aw_epoch;
        writes_addr.push_back(write);
        if (aw_budget > 0) aw_budget--;
      end
      if (axi_wvalid && axi_wready) begin
        wbeat_t beat;
        beat.data = axi_wdata;
        beat.strb = axi_wstrb;
        beat.last = axi_wlast;
        beat.epoch = unit_epoch;
        writes_data.push_back(beat);
        if (w_budget > 0) w_budget--;
      end
      match_writes();
      axi_awready <= chance(aw_ready_pct) && aw_budget != 0;
      axi_wready  <= chance(w_ready_pct) && w_budget != 0;

      // Write responses in order
      if (axi_bvalid && axi_bready) begin
        axi_bvalid <= 1'b0;
        commit_write(bresp_queue.pop_front());
        writes_outstanding--;
      end
      if ((!axi_bvalid || axi_bready) && bresp_queue.size() != 0 && !hold_b) begin
        if (bresp_queue[0].ready_cycle <= cycle && !chance(b_stall_pct)) begin
          axi_bvalid <= 1'b1;
          axi_bid <= 1'b0;
          axi_bresp <= bresp_queue[0].resp;
        end
      end
    end
  end

  // Nothing owed, allowing for a write response taken in this cycle
  function automatic bit quiet_at_fence();
    return !any_read_outstanding() && writes_addr.size() == 0 && writes_data.size() == 0 &&
        (bresp_queue.size() == 0 || (bresp_queue.size() == 1 && axi_bvalid && axi_bready));
  endfunction

  // Nothing owed at the end of a test
  function automatic bit quiet();
    return !any_read_outstanding() && writes_addr.size() == 0 && writes_data.size() == 0 &&
        bresp_queue.size() == 0 && !axi_rvalid && !axi_bvalid;
  endfunction

endmodule

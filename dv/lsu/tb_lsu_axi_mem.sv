// AXI4 memory model for the bv_lsu testbench: random latency, out-of-order and
// interleaved read IDs, SLVERR/DECERR pages, backpressure on every channel
module tb_lsu_axi_mem (
    input  logic         clk,
    input  logic         axi_rst_n,
    input  logic         axi_arvalid,
    output logic         axi_arready,
    input  logic [  4:0] axi_arid,
    input  logic [ 55:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    output logic         axi_rvalid,
    input  logic         axi_rready,
    output logic [  4:0] axi_rid,
    output logic [255:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast,
    input  logic         axi_awvalid,
    output logic         axi_awready,
    input  logic [ 55:0] axi_awaddr,
    input  logic [  7:0] axi_awlen,
    input  logic         axi_wvalid,
    output logic         axi_wready,
    input  logic [255:0] axi_wdata,
    input  logic [ 31:0] axi_wstrb,
    input  logic         axi_wlast,
    output logic         axi_bvalid,
    input  logic         axi_bready,
    output logic [  1:0] axi_bresp
);

  // Knobs, set by the test
  int unsigned lat_min = 2;
  int unsigned lat_max = 12;
  int unsigned ready_pct = 80;
  int unsigned r_stall_pct = 10;
  int unsigned switch_pct = 30;
  int unsigned b_lat_min = 0;
  int unsigned b_lat_max = 8;
  bit due_order = 0;
  bit w_hold = 0;
  // With hold_read set, a read that covers hold_beat is never answered
  bit hold_read = 0;
  longint unsigned hold_beat = 0;

  // Memory and error pages
  byte unsigned mem[longint unsigned];
  bit [1:0] err_page[longint unsigned];

  typedef struct {
    logic [4:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned next;
    longint unsigned due;
  } read_t;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned seen;
    logic [1:0] resp;
    longint unsigned due;
    logic [255:0] data[8];
    logic [31:0] strb[8];
  } write_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    logic last;
  } wbeat_t;

  read_t reads[$];
  wbeat_t wq[$];
  write_t writes[$];
  longint unsigned cycle;
  int cur;
  int unsigned reads_done;
  int unsigned writes_done;

  function automatic byte unsigned init_byte(longint unsigned a);
    return byte'((a * 64'd2654435761) >> 11);
  endfunction

  function automatic byte unsigned rd_byte(longint unsigned a);
    if (mem.exists(a)) return mem[a];
    return init_byte(a);
  endfunction

  function automatic logic [1:0] page_resp(longint unsigned a);
    longint unsigned p = a >> 12;
    if (err_page.exists(p)) return err_page[p];
    return 2'd0;
  endfunction

  function automatic bit held(read_t r);
    return hold_read && hold_beat >= r.addr && hold_beat < r.addr + 32 * r.beats;
  endfunction

  function automatic logic [255:0] beat_data(longint unsigned a);
    logic [255:0] d;
    for (int i = 0; i < 32; i++) d[i*8+:8] = rd_byte(a + longint'(i));
    return d;
  endfunction

  initial begin
    axi_arready = 0;
    axi_rvalid = 0;
    axi_awready = 0;
    axi_wready = 0;
    axi_bvalid = 0;
    cycle = 0;
    cur = -1;
  end

  always @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      axi_arready <= 0;
      axi_rvalid  <= 0;
      axi_awready <= 0;
      axi_wready  <= 0;
      axi_bvalid  <= 0;
      reads.delete();
      writes.delete();
      wq.delete();
      cur = -1;
    end else begin
      cycle++;

      // read address
      if (axi_arvalid && axi_arready) begin
        read_t r;
        r.id = axi_arid;
        r.addr = axi_araddr;
        r.beats = axi_arlen + 1;
        r.next = 0;
        r.due = cycle + lat_min + $urandom_range(lat_max - lat_min);
        assert (axi_araddr[4:0] == 0 && ((axi_araddr & 56'hfff) + r.beats * 32) <= 4096)
        else $error("read crosses a page or is unaligned: %h len %0d", axi_araddr, axi_arlen);
        reads.push_back(r);
      end
      axi_arready <= ($urandom_range(99) < ready_pct);

      // read data, any due read that is the oldest of its ID, bursts of different IDs
      // may interleave
      if (axi_rvalid && axi_rready) begin
        reads[cur].next++;
        if (reads[cur].next == reads[cur].beats) begin
          reads.delete(cur);
          reads_done++;
          cur = -1;
        end else if ($urandom_range(99) < switch_pct) begin
          cur = -1;
        end
        axi_rvalid <= 0;
      end
      if (!axi_rvalid || axi_rready) begin
        automatic int due[$];
        if (cur < 0) begin
          foreach (reads[i]) begin
            automatic bit oldest = 1;
            for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) oldest = 0;
            if (reads[i].due <= cycle && oldest && !held(reads[i])) due.push_back(i);
          end
          if (due.size() > 0) cur = due[$urandom_range(due.size()-1)];
          // with due_order the read that became due first goes first
          if (due_order) foreach (due[i]) if (reads[due[i]].due < reads[cur].due) cur = due[i];
        end
        if (cur >= 0 && $urandom_range(99) >= r_stall_pct) begin
          automatic longint unsigned a = reads[cur].addr + 32 * reads[cur].next;
          axi_rvalid <= 1;
          axi_rid    <= reads[cur].id;
          axi_rdata  <= beat_data(a);
          axi_rresp  <= page_resp(a);
          axi_rlast  <= reads[cur].next + 1 == reads[cur].beats;
        end else begin
          axi_rvalid <= 0;
        end
      end

      // write address and data
      if (axi_awvalid && axi_awready) begin
        write_t w;
        w.addr  = axi_awaddr;
        w.beats = axi_awlen + 1;
        w.seen  = 0;
        w.resp  = page_resp(axi_awaddr);
        w.due   = 0;
        assert (axi_awaddr[4:0] == 0 && ((axi_awaddr & 56'hfff) + w.beats * 32) <= 4096)
        else $error("write crosses a page or is unaligned: %h len %0d", axi_awaddr, axi_awlen);
        writes.push_back(w);
      end
      // write data may arrive before its address
      if (axi_wvalid && axi_wready) wq.push_back('{axi_wdata, axi_wstrb, axi_wlast});
      while (wq.size() > 0) begin
        automatic int k = -1;
        foreach (writes[i]) if (k < 0 && writes[i].seen < writes[i].beats) k = i;
        if (k < 0) break;
        begin
          writes[k].data[writes[k].seen] = wq[0].data;
          writes[k].strb[writes[k].seen] = wq[0].strb;
          writes[k].seen++;
          assert (wq[0].last == (writes[k].seen == writes[k].beats))
          else $error("wlast on the wrong beat");
          if (writes[k].seen == writes[k].beats)
            writes[k].due = cycle + 1 + $urandom_range(b_lat_max, b_lat_min);
          void'(wq.pop_front());
        end
      end
      axi_awready <= ($urandom_range(99) < ready_pct);
      axi_wready  <= ($urandom_range(99) < ready_pct) && !w_hold;

      // write responses in order
      if (axi_bvalid && axi_bready) begin
        void'(writes.pop_front());
        writes_done++;
        axi_bvalid <= 0;
      end else if (!axi_bvalid && writes.size() > 0 && writes[0].seen == writes[0].beats &&
                   writes[0].due <= cycle) begin
        // the write becomes visible with its response, so reads race with it
        axi_bvalid <= 1;
        axi_bresp  <= writes[0].resp;
        if (writes[0].resp == 2'd0)
          for (int n = 0; n < int'(writes[0].beats); n++)
          for (int i = 0; i < 32; i++)
          if (writes[0].strb[n][i])
            mem[writes[0].addr+longint'(32*n+i)] = writes[0].data[n][i*8+:8];
      end
    end
  end

endmodule

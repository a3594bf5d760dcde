// Cache tracker unit testbench

`timescale 1ns / 1ps

module tb_cachetrk
  import jy_pkg::*;
#(
  parameter int unsigned Trackers = 128
);

  localparam int unsigned MaxCycles = 100000;

  typedef struct {
    logic [TagWidth-1:0]      tag;
    d2h_req_op_e              opcode;
    logic [LineAddrWidth-1:0] addr;
    logic [IdWidth-1:0]       id;
    longint                   due;
    bit                       answered;
  } host_req_t;

  typedef struct {
    logic [TagWidth-1:0]      tag;
    logic [LineAddrWidth-1:0] addr;
    h2d_snp_op_e              opcode;
    longint                   due;
  } cache_snoop_t;

  logic clk;
  logic raw_por_n;
  logic raw_rst_n;
  logic por_rst_n;
  logic rst_n;
  logic sticky_we;
  logic port_en;
  logic link_down;
  longint cycle;
  int errors;

  // Link side
  logic          snp_valid;
  logic          snp_ready;
  link_msg_t     snp_msg;
  logic          go_valid;
  logic          go_ready;
  link_msg_t     go_msg;
  logic          data_valid;
  logic          data_ready;
  link_msg_t     data_msg;
  logic          req_valid;
  logic          req_ready;
  link_msg_t     req_msg;
  logic          rsp_valid;
  logic          rsp_ready;
  link_msg_t     rsp_msg;
  logic          dat_valid;
  logic          dat_ready;
  link_msg_t     dat_msg;

  // Cache side
  logic          c_req_valid;
  logic          c_req_ready;
  cache_req_t    c_req;
  logic          c_snp_valid;
  logic          c_snp_ready;
  cache_snp_t    c_snp;
  logic          c_cmp_valid;
  logic          c_cmp_ready;
  cache_cmp_t    c_cmp;
  logic          c_srsp_valid;
  logic          c_srsp_ready;
  cache_srsp_t   c_srsp;
  logic          c_dat_valid;
  logic          c_dat_ready;
  cache_dat_t    c_dat;
  logic          flush_req;
  logic          flush_ack;
  logic          drained;
  proto_events_t proto_events;

  // Host model
  host_req_t    host_reqs[$];
  link_msg_t    go_queue[$];
  link_msg_t    data_queue[$];
  link_msg_t    snp_queue[$];
  logic [LineWidth-1:0] host_line[logic [LineAddrWidth-1:0]];
  bit           host_hold;
  int           host_lat;
  logic [IdWidth-1:0] next_id;
  int           ready_pct;
  int           go_first_pct;

  // Cache model
  cache_req_t   cache_req_queue[$];
  cache_snoop_t cache_snoops[$];
  cache_dat_t   cache_dat_queue[$];
  cache_srsp_t  cache_srsp_queue[$];
  logic [LineWidth-1:0] cache_line[logic [LineAddrWidth-1:0]];
  bit           cache_given_away[logic [LineAddrWidth-1:0]];
  bit           evict_pending[logic [LineAddrWidth-1:0]];
  bit           expect_bogus[logic [LineAddrWidth-1:0]];
  int           snoop_give_away;
  bit           flush_auto;
  bit           data_first;
  string        scenario;

  // Link messages seen by the host, for the directed cases
  typedef struct {
    logic [3:0]          opcode;
    logic [TagWidth-1:0] tag;
    logic [IdWidth-1:0]  id;
    logic                flag;
    longint              at;
  } seen_t;
  seen_t        seen_rsp[$];
  seen_t        seen_dat[$];

  // Scoreboard
  int reads_done;
  int evicts_done;
  int pulls;
  int bogus_wb;
  int good_wb;
  int errors_seen;
  int snoop_rsps;
  int snoop_data;
  int comp_acks;
  int second_events;
  bit ack_allowed[256];
  int outstanding;

  jy_rst_ctrl u_rst_ctrl (
    .clk_i      (clk),
    .por_rst_ni (raw_por_n),
    .rst_ni     (raw_rst_n),
    .por_rst_no (por_rst_n),
    .func_rst_no(rst_n),
    .sticky_we_o(sticky_we),
    .port_en_o  (port_en)
  );

  jy_cachetrk #(
    .Trackers(Trackers)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .port_en_i         (port_en),
    .link_down_i       (link_down),
    .snp_valid_i       (snp_valid),
    .snp_ready_o       (snp_ready),
    .snp_msg_i         (snp_msg),
    .go_valid_i        (go_valid),
    .go_ready_o        (go_ready),
    .go_msg_i          (go_msg),
    .data_valid_i      (data_valid),
    .data_ready_o      (data_ready),
    .data_msg_i        (data_msg),
    .req_valid_o       (req_valid),
    .req_ready_i       (req_ready),
    .req_msg_o         (req_msg),
    .rsp_valid_o       (rsp_valid),
    .rsp_ready_i       (rsp_ready),
    .rsp_msg_o         (rsp_msg),
    .dat_valid_o       (dat_valid),
    .dat_ready_i       (dat_ready),
    .dat_msg_o         (dat_msg),
    .cache_req_valid_i (c_req_valid),
    .cache_req_ready_o (c_req_ready),
    .cache_req_i       (c_req),
    .cache_snp_valid_o (c_snp_valid),
    .cache_snp_ready_i (c_snp_ready),
    .cache_snp_o       (c_snp),
    .cache_cmp_valid_o (c_cmp_valid),
    .cache_cmp_ready_i (c_cmp_ready),
    .cache_cmp_o       (c_cmp),
    .cache_srsp_valid_i(c_srsp_valid),
    .cache_srsp_ready_o(c_srsp_ready),
    .cache_srsp_i      (c_srsp),
    .cache_dat_valid_i (c_dat_valid),
    .cache_dat_ready_o (c_dat_ready),
    .cache_dat_i       (c_dat),
    .cache_flush_req_o (flush_req),
    .cache_flush_ack_i (flush_ack),
    .drained_o         (drained),
    .proto_events_o    (proto_events)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic logic [LineWidth-1:0] random_line();
    logic [LineWidth-1:0] value;
    for (int i = 0; i < LineWidth / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic link_msg_t host_msg(msg_class_e cls, logic [3:0] opcode,
                                         logic [TagWidth-1:0] tag, logic [IdWidth-1:0] id);
    link_msg_t msg;
    msg = '0;
    msg.hdr.cls = cls;
    msg.hdr.opcode = opcode;
    msg.hdr.tag = tag;
    msg.hdr.id = id;
    msg.full = 1'b1;
    msg.be = '1;
    return msg;
  endfunction

  // Host: take requests, answer them later
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      req_ready <= 1'b0;
      rsp_ready <= 1'b0;
      dat_ready <= 1'b0;
      go_valid <= 1'b0;
      data_valid <= 1'b0;
      snp_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        host_req_t r;
        if (req_msg.hdr.cls != MC_CACHE_REQ) fail("request class");
        foreach (host_reqs[i]) begin
          if (host_reqs[i].tag == req_msg.hdr.tag) fail($sformatf("tag %0d in use", req_msg.hdr.tag));
        end
        r.tag = req_msg.hdr.tag;
        r.opcode = d2h_req_op_e'(req_msg.hdr.opcode);
        r.addr = req_msg.hdr.addr;
        r.id = next_id;
        r.due = cycle + longint'($urandom_range(host_lat, 1));
        r.answered = 1'b0;
        next_id = next_id + 1'b1;
        host_reqs.push_back(r);
      end

      // Answer due requests
      if (!host_hold && !link_down) begin
        foreach (host_reqs[i]) begin
          if (!host_reqs[i].answered && host_reqs[i].due <= cycle) begin
            host_req_t r;
            r = host_reqs[i];
            host_reqs[i].answered = 1'b1;
            unique case (r.opcode)
              OP_RD_SHARED, OP_RD_OWN: begin
                link_msg_t go;
                link_msg_t data;
                host_line[r.addr] = random_line();
                go = host_msg(MC_CACHE_RSP, (r.opcode == OP_RD_OWN) ? 4'(OP_GO_E) : 4'(OP_GO_S),
                              r.tag, r.id);
                data = host_msg(MC_CACHE_DATA, 4'(OP_H2D_DATA), r.tag, '0);
                data.data = host_line[r.addr];
                if (chance(go_first_pct)) begin
                  go_queue.push_back(go);
                  data_queue.push_back(data);
                end else begin
                  data_queue.push_back(data);
                  repeat ($urandom_range(3, 0)) data_queue.push_back(data_queue.pop_back());
                  go_queue.push_back(go);
                end
              end
              OP_CLEAN_EVICT: begin
                go_queue.push_back(host_msg(MC_CACHE_RSP, 4'(OP_GO_I), r.tag, r.id));
                host_reqs.delete(i);
              end
              default: go_queue.push_back(host_msg(MC_CACHE_RSP, 4'(OP_GO_WRITEPULL), r.tag,
                                                   r.id));
            endcase
            break;
          end
        end
      end

      // Drive GO, data and snoops
      if (go_valid && go_ready) go_valid <= 1'b0;
      if ((!go_valid || go_ready) && go_queue.size() > 0 && chance(ready_pct)) begin
        go_valid <= 1'b1;
        go_msg <= go_queue.pop_front();
      end
      if (data_valid && data_ready) data_valid <= 1'b0;
      if ((!data_valid || data_ready) && data_queue.size() > 0 && chance(ready_pct)) begin
        data_valid <= 1'b1;
        data_msg <= data_queue.pop_front();
      end
      if (snp_valid && snp_ready) snp_valid <= 1'b0;
      if ((!snp_valid || snp_ready) && snp_queue.size() > 0) begin
        snp_valid <= 1'b1;
        snp_msg <= snp_queue.pop_front();
      end
      if (link_down) begin
        go_valid <= 1'b0;
        data_valid <= 1'b0;
        snp_valid <= 1'b0;
      end

      // Check responses and data
      if (rsp_valid && rsp_ready) begin
        seen_rsp.push_back('{opcode: rsp_msg.hdr.opcode, tag: rsp_msg.hdr.tag, id: rsp_msg.hdr.id,
                             flag: rsp_msg.hdr.flag, at: cycle});
        if (rsp_msg.hdr.opcode == 4'(OP_COMP_ACK)) begin
          int found;
          found = -1;
          foreach (host_reqs[i]) if (host_reqs[i].id == rsp_msg.hdr.id) found = i;
          if (found < 0) fail($sformatf("CompAck id %0d unknown", rsp_msg.hdr.id));
          else if (!ack_allowed[rsp_msg.hdr.id]) fail("CompAck before the cache took the line");
          else host_reqs.delete(found);
          comp_acks++;
        end else begin
          snoop_rsps++;
        end
      end
      if (dat_valid && dat_ready) begin
        seen_dat.push_back('{opcode: dat_msg.hdr.opcode, tag: dat_msg.hdr.tag, id: dat_msg.hdr.id,
                             flag: dat_msg.hdr.flag, at: cycle});

        // Check the whole-line form of Cache Data
        if (dat_msg.hdr.cls != MC_CACHE_DATA || !dat_msg.full || dat_msg.be_en || dat_msg.be != '1) begin
          fail($sformatf("Cache Data tag %0d: class %0d full %0b be_en %0b be %h, expected a whole line",
                         dat_msg.hdr.tag, dat_msg.hdr.cls, dat_msg.full, dat_msg.be_en, dat_msg.be));
        end

        if (dat_msg.hdr.opcode == 4'(OP_D2H_WB_DATA)) begin
          int found;
          found = -1;
          foreach (host_reqs[i]) begin
            if (host_reqs[i].tag == dat_msg.hdr.tag && host_reqs[i].opcode == OP_DIRTY_EVICT) begin
              found = i;
            end
          end
          if (found < 0) begin
            fail($sformatf("write-back for tag %0d unknown", dat_msg.hdr.tag));
          end else begin
            logic [LineAddrWidth-1:0] addr;
            addr = host_reqs[found].addr;
            if (dat_msg.hdr.id != host_reqs[found].id) fail("write-back id");
            if (dat_msg.hdr.flag != (expect_bogus.exists(addr) && expect_bogus[addr])) begin
              fail($sformatf("write-back at %h: bogus %0b", addr, dat_msg.hdr.flag));
            end
            if (!dat_msg.hdr.flag && dat_msg.data != cache_line[addr]) fail("write-back data");
            if (dat_msg.hdr.flag) bogus_wb++;
            else good_wb++;
            host_reqs.delete(found);
          end
        end else begin
          snoop_data++;
        end
      end
      rsp_ready <= chance(ready_pct);
      dat_ready <= chance(ready_pct);
      req_ready <= chance(ready_pct);
    end
  end

  // Cache: requests, completions, snoops and the flush
  always @(posedge clk) begin
    if (!rst_n) begin
      c_req_valid <= 1'b0;
      c_cmp_ready <= 1'b0;
      c_snp_ready <= 1'b0;
      c_srsp_valid <= 1'b0;
      c_dat_valid <= 1'b0;
      flush_ack <= 1'b0;
    end else begin
      if (c_req_valid && c_req_ready) begin
        c_req_valid <= 1'b0;
        outstanding++;
      end
      if ((!c_req_valid || c_req_ready) && cache_req_queue.size() > 0) begin
        c_req_valid <= 1'b1;
        c_req <= cache_req_queue.pop_front();
      end

      // Completions
      if (c_cmp_valid && c_cmp_ready) begin
        unique case (c_cmp.kind)
          CK_READ: begin
            reads_done++;
            outstanding--;
            if (c_cmp.err) begin
              errors_seen++;
              if (!c_cmp.poison || c_cmp.state != CS_I) fail("failed read not poisoned");
            end else begin
              int found;
              found = -1;
              foreach (host_reqs[i]) if (host_reqs[i].addr == c_cmp.addr) found = i;
              if (found < 0) begin
                // A completion presented before link down arrives after the host forgot it
                if (!link_down) fail($sformatf("read completion at %h unknown", c_cmp.addr));
                else if (c_cmp.data != host_line[c_cmp.addr]) fail("read data");
              end else begin
                if (c_cmp.data != host_line[c_cmp.addr]) fail("read data");
                if (c_cmp.state != ((host_reqs[found].opcode == OP_RD_OWN) ? CS_E : CS_S)) begin
                  fail("read state");
                end
                ack_allowed[host_reqs[found].id] = 1'b1;
              end
            end
          end
          CK_EVICT: begin
            evicts_done++;
            outstanding--;
            if (c_cmp.err) errors_seen++;
            evict_pending.delete(c_cmp.addr);
          end
          default: begin
            pulls++;
            if (cache_given_away.exists(c_cmp.addr) && cache_given_away[c_cmp.addr]) begin
              fail($sformatf("write pull at %h after a snoop took the line", c_cmp.addr));
            end
            cache_dat_queue.push_back('{kind: DK_WB, tag: '0, addr: c_cmp.addr, poison: 1'b0,
                                       data: cache_line[c_cmp.addr]});
          end
        endcase
      end

      // Snoops: answer from the present state after a while
      if (c_snp_valid && c_snp_ready) begin
        cache_snoops.push_back('{tag: c_snp.tag, addr: c_snp.addr, opcode: c_snp.opcode,
                                 due: cycle + longint'($urandom_range(6, 1))});
      end
      if (cache_snoops.size() > 0 && cache_snoops[0].due <= cycle) begin
        cache_snoop_t s;
        bit owned;
        s = cache_snoops.pop_front();
        owned = cache_line.exists(s.addr)
                && !(cache_given_away.exists(s.addr) && cache_given_away[s.addr]);
        if (owned && data_first && s.opcode == OP_SNP_DATA) begin
          cache_srsp_queue.push_back('{opcode: OP_RSP_S_FWD_M, tag: s.tag});
          cache_dat_queue.push_back('{kind: DK_SNOOP, tag: s.tag, addr: s.addr, poison: 1'b0,
                                     data: cache_line[s.addr]});
        end else if (owned) begin
          cache_srsp_queue.push_back('{opcode: OP_RSP_I_FWD_M, tag: s.tag});
          cache_dat_queue.push_back('{kind: DK_SNOOP, tag: s.tag, addr: s.addr, poison: 1'b0,
                                     data: cache_line[s.addr]});
          cache_given_away[s.addr] = 1'b1;
          if (evict_pending.exists(s.addr)) expect_bogus[s.addr] = 1'b1;
          snoop_give_away++;
        end else begin
          cache_srsp_queue.push_back('{opcode: OP_RSP_I, tag: s.tag});
        end
      end

      if (c_srsp_valid && c_srsp_ready) c_srsp_valid <= 1'b0;
      if ((!c_srsp_valid || c_srsp_ready) && cache_srsp_queue.size() > 0 && chance(ready_pct)
          && !(data_first && (cache_dat_queue.size() > 0 || (c_dat_valid && !c_dat_ready)))) begin
        c_srsp_valid <= 1'b1;
        c_srsp <= cache_srsp_queue.pop_front();
      end
      if (c_dat_valid && c_dat_ready) c_dat_valid <= 1'b0;
      if ((!c_dat_valid || c_dat_ready) && cache_dat_queue.size() > 0 && chance(ready_pct)) begin
        c_dat_valid <= 1'b1;
        c_dat <= cache_dat_queue.pop_front();
      end

      if (flush_auto) flush_ack <= flush_req;
      c_cmp_ready <= chance(ready_pct);
      c_snp_ready <= chance(ready_pct);
    end
  end

  // Count the compare paths taken
  int held_hits = 0;
  int alloc_hits = 0;
  int go_bypass_hits = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_entries.give_hit_held) held_hits++;
    if (rst_n && dut.u_entries.give_hit_alloc && dut.u_entries.req_fire) alloc_hits++;
    if (rst_n && dut.u_entries.go_fire && (|dut.u_entries.give_hit)) go_bypass_hits++;
  end

  // Count second-request events
  always @(posedge clk) begin
    if (rst_n && proto_events.cache_second_req) second_events++;
    if (rst_n && proto_events.cache_unknown_tag) fail("unknown tag logged");
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done(int bound, string what);
    int waited;
    waited = 0;
    while (outstanding != 0 || cache_req_queue.size() != 0 || c_req_valid
           || host_reqs.size() != 0 || cache_snoops.size() != 0 || cache_srsp_queue.size() != 0
           || cache_dat_queue.size() != 0 || c_srsp_valid || c_dat_valid || snp_queue.size() != 0
           || snp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > bound) begin
        $fatal(1, "%s: stuck, %0d outstanding, %0d at the host", what, outstanding,
               host_reqs.size());
      end
    end
    wait_cycles(5);
  endtask

  function automatic logic [LineAddrWidth-1:0] line(int n);
    return LineAddrWidth'(64'h10_0000 + 64'(n) * 64'd3);
  endfunction

  task automatic request(d2h_req_op_e opcode, logic [LineAddrWidth-1:0] addr);
    if (opcode == OP_DIRTY_EVICT || opcode == OP_CLEAN_EVICT) begin
      if (!cache_line.exists(addr)) cache_line[addr] = random_line();
      evict_pending[addr] = 1'b1;
      cache_given_away[addr] = 1'b0;
      expect_bogus[addr] = 1'b0;
    end
    cache_req_queue.push_back('{opcode: opcode, addr: addr});
  endtask

  task automatic snoop(h2d_snp_op_e opcode, logic [TagWidth-1:0] tag,
                       logic [LineAddrWidth-1:0] addr);
    link_msg_t msg;
    msg = host_msg(MC_CACHE_REQ, 4'(opcode), tag, '0);
    msg.hdr.addr = addr;
    snp_queue.push_back(msg);
  endtask

  task automatic test_reads();
    $display("[%0d] reads", cycle);
    for (int i = 0; i < 300; i++) request($urandom_range(1, 0) ? OP_RD_OWN : OP_RD_SHARED, line(i));
    wait_done(20000, "reads");
    $display("[%0d] reads: %0d done, %0d CompAck", cycle, reads_done, comp_acks);
    if (reads_done != 300 || comp_acks != 300) fail("read count");
  endtask

  task automatic test_evictions();
    $display("[%0d] evictions and write pull", cycle);
    for (int i = 0; i < 100; i++) begin
      request((i % 3 == 0) ? OP_CLEAN_EVICT : OP_DIRTY_EVICT, line(1000 + i));
    end
    wait_done(20000, "evictions");
    $display("[%0d] evictions: %0d done, %0d pulls, %0d write-backs", cycle, evicts_done, pulls,
             good_wb);
    if (evicts_done != 100 || pulls != 66 || good_wb != 66) fail("eviction count");
  endtask

  task automatic test_snoops();
    $display("[%0d] snoops mixed with requests", cycle);
    for (int i = 0; i < 60; i++) begin
      cache_line[line(2000 + i)] = random_line();
      cache_given_away[line(2000 + i)] = 1'b0;
      snoop((i % 2) ? OP_SNP_INV : OP_SNP_DATA, 8'(i), line(2000 + (i % 40)));
      request(OP_RD_SHARED, line(3000 + i));
    end
    wait_done(20000, "snoops");
    $display("[%0d] snoops: %0d responses, %0d data", cycle, snoop_rsps, snoop_data);
    if (snoop_rsps != 60 || snoop_data != 40) fail("snoop count");
  endtask

  // A snoop takes a line whose DirtyEvict waits on REQ behind a full tracker
  task automatic test_conflict();
    logic [LineAddrWidth-1:0] victim;
    int bogus0;
    $display("[%0d] snoop conflict with a full tracker", cycle);
    bogus0 = bogus_wb;
    host_hold = 1'b1;
    for (int i = 0; i < int'(Trackers); i++) request(OP_RD_SHARED, line(4000 + i));
    victim = line(9000);
    request(OP_DIRTY_EVICT, victim);
    wait_cycles(int'(Trackers) * 3 + 50);
    if (c_req_ready || !c_req_valid || c_req.addr != victim) fail("DirtyEvict not held on REQ");
    snoop(OP_SNP_INV, 8'hA5, victim);
    wait_cycles(30);
    if (!c_req_valid) fail("DirtyEvict no longer held");
    host_hold = 1'b0;

    // A pending eviction in the tracker
    request(OP_DIRTY_EVICT, line(9001));
    wait_done(30000, "conflict held");
    host_hold = 1'b1;
    request(OP_DIRTY_EVICT, line(9002));
    wait_cycles(20);
    snoop(OP_SNP_DATA, 8'h5A, line(9002));
    wait_cycles(40);
    host_hold = 1'b0;
    wait_done(30000, "conflict pending");
    $display("[%0d] conflict: %0d bogus write-backs", cycle, bogus_wb - bogus0);
    if (bogus_wb - bogus0 != 2) fail("bogus write-back count");
  endtask

  task automatic test_second_request();
    $display("[%0d] second request to a pending line", cycle);
    host_hold = 1'b1;
    second_events = 0;
    request(OP_RD_SHARED, line(5000));
    wait_cycles(10);
    cache_req_queue.push_back('{opcode: OP_RD_OWN, addr: line(5000)});
    wait_cycles(20);
    if (second_events != 1) fail("second request not logged");
    host_hold = 1'b0;
    wait_done(2000, "second request");
  endtask

  // Link down with reads, evictions and a write pull outstanding
  task automatic test_link_down();
    int err0;
    $display("[%0d] link down with requests outstanding", cycle);
    err0 = errors_seen;
    host_hold = 1'b1;
    for (int i = 0; i < 20; i++) request(OP_RD_SHARED, line(6000 + i));
    for (int i = 0; i < 5; i++) request(OP_DIRTY_EVICT, line(7000 + i));
    wait_cycles(100);
    host_hold = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    link_down = 1'b1;
    host_reqs.delete();
    go_queue.delete();
    data_queue.delete();
    for (int i = 0; i < 4; i++) request(OP_CLEAN_EVICT, line(8000 + i));
    fork
      begin
        int waited;
        waited = 0;
        while (!drained) begin
          @(posedge clk);
          if (req_valid || rsp_valid || dat_valid) fail("link down: message sent");
          waited++;
          if (waited > 5000) $fatal(1, "link down: not drained");
        end
      end
    join
    if (!flush_ack) fail("drained without flush acknowledge");
    $display("[%0d] link down: drained, %0d failed completions", cycle, errors_seen - err0);
    if (outstanding != 0) fail($sformatf("link down: %0d outstanding", outstanding));
    evict_pending.delete();
    wait_cycles(5);
    @(negedge clk);
    link_down = 1'b0;
    wait_cycles(10);
    if (flush_req) fail("flush request after link up");
    test_reads_after();
  endtask

  task automatic test_reads_after();
    int reads0;
    reads0 = reads_done;
    for (int i = 0; i < 50; i++) request(OP_RD_OWN, line(10000 + i));
    wait_done(20000, "reads after link down");
    if (reads_done - reads0 != 50) fail("reads after link down");
  endtask

  // Snoop data reaches the link before the snoop response
  task automatic test_snoop_data_first();
    logic [LineAddrWidth-1:0] victim;
    $display("[%0d] snoop data before the snoop response", cycle);
    data_first = 1'b1;
    victim = line(11000);
    cache_line[victim] = random_line();
    cache_given_away[victim] = 1'b0;
    seen_rsp.delete();
    seen_dat.delete();
    snoop(OP_SNP_DATA, 8'h3C, victim);
    for (int waited = 0; seen_rsp.size() == 0 || seen_dat.size() == 0; waited++) begin
      if (waited > 2000) $fatal(1, "snoop data first: no response or data");
      @(posedge clk);
    end
    wait_done(2000, "snoop data first");
    data_first = 1'b0;
    if (seen_dat.size() != 1 || seen_rsp.size() != 1) begin
      fail("snoop data first: expected one response and one data message");
    end else begin
      $display("[%0d] snoop data at cycle %0d, response %0d at cycle %0d", cycle, seen_dat[0].at,
               seen_rsp[0].opcode, seen_rsp[0].at);
      if (seen_dat[0].opcode != 4'(OP_D2H_SNP_DATA) || seen_dat[0].tag != 8'h3C) fail("snoop data");
      if (seen_rsp[0].opcode != 4'(OP_RSP_S_FWD_M) || seen_rsp[0].tag != 8'h3C) fail("snoop response");
      if (seen_dat[0].at >= seen_rsp[0].at) fail("snoop data did not lead the response");
    end
    if (!dut.u_snoop.table_empty) fail("snoop table not empty after response and data");
  endtask

  // A tracker index is reused while the first write-back is on its way to the host
  task automatic test_tag_reuse();
    logic [LineAddrWidth-1:0] first;
    logic [LineAddrWidth-1:0] second;
    seen_t wb[$];
    $display("[%0d] tracker index reuse across write-backs", cycle);
    first = line(12000);
    second = line(12001);
    seen_dat.delete();
    request(OP_DIRTY_EVICT, first);
    wait_done(2000, "first write-back");
    request(OP_DIRTY_EVICT, second);
    wait_done(2000, "second write-back");
    foreach (seen_dat[i]) if (seen_dat[i].opcode == 4'(OP_D2H_WB_DATA)) wb.push_back(seen_dat[i]);
    if (wb.size() != 2) begin
      fail("tag reuse: expected two write-backs");
    end else begin
      $display("[%0d] write-backs: tag %0d id %0d, tag %0d id %0d", cycle, wb[0].tag, wb[0].id,
               wb[1].tag, wb[1].id);
      if (wb[0].tag != wb[1].tag) fail("tag reuse: second eviction did not reuse the index");
      if (wb[0].id == wb[1].id) fail("tag reuse: write-backs carry the same completion id");
      if (wb[0].flag || wb[1].flag) fail("tag reuse: bogus write-back");
    end
  endtask

  // Wait until the snoop response for a tag leaves on the link, at a falling edge
  task automatic wait_response(logic [TagWidth-1:0] tag);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "no snoop response for tag %0d", tag);
    end while (!(rsp_valid && rsp_ready && rsp_msg.hdr.opcode != 4'(OP_COMP_ACK)
                 && rsp_msg.hdr.tag == tag));
  endtask

  // Send the GO_WRITEPULL of the eviction of a line from the host
  task automatic write_pull(logic [LineAddrWidth-1:0] addr);
    int found;
    found = -1;
    foreach (host_reqs[i]) if (host_reqs[i].addr == addr && !host_reqs[i].answered) found = i;
    if (found < 0) begin
      fail($sformatf("no eviction of %h at the host", addr));
    end else begin
      host_reqs[found].answered = 1'b1;
      go_queue.push_back(host_msg(MC_CACHE_RSP, 4'(OP_GO_WRITEPULL), host_reqs[found].tag,
                                  host_reqs[found].id));
    end
  endtask

  // A snoop takes the line of a DirtyEvict held on REQ, allocated in the compare cycle or
  // pending in the tracker, with GO_WRITEPULL in the earliest cycle the host can send it
  task automatic test_held_dirty_evict();
    int bogus0;
    int pulls0;
    $display("[%0d] snoop against held, allocated and pending DirtyEvicts", cycle);
    bogus0 = bogus_wb;
    pulls0 = pulls;
    ready_pct = 100;
    host_hold = 1'b1;

    // Held on REQ while the link queue is full
    force req_ready = 1'b0;
    request(OP_DIRTY_EVICT, line(13000));
    wait_cycles(10);
    if (!c_req_valid || c_req_ready) fail("DirtyEvict not held on REQ");
    snoop(OP_SNP_INV, 8'h11, line(13000));
    wait_response(8'h11);
    wait_cycles(5);
    release req_ready;
    wait_cycles(10);
    write_pull(line(13000));
    wait_cycles(40);

    // Accepted in the compare cycle
    force req_ready = 1'b0;
    request(OP_DIRTY_EVICT, line(13001));
    wait_cycles(10);
    snoop(OP_SNP_INV, 8'h12, line(13001));
    wait_response(8'h12);
    release req_ready;
    wait_cycles(10);
    write_pull(line(13001));
    wait_cycles(40);

    // Pending in the tracker, GO_WRITEPULL in the compare cycle and one cycle later
    for (int delay = 0; delay < 2; delay++) begin
      logic [LineAddrWidth-1:0] victim;
      victim = line(13002 + delay);
      request(OP_DIRTY_EVICT, victim);
      wait_cycles(10);
      snoop(OP_SNP_INV, 8'(8'h13 + delay), victim);
      wait_response(8'(8'h13 + delay));
      repeat (delay) @(negedge clk);
      write_pull(victim);
      wait_cycles(40);
    end

    host_hold = 1'b0;
    ready_pct = 70;
    wait_done(5000, "held dirty evict");
    $display("[%0d] held dirty evict: %0d bogus write-backs, %0d pulls", cycle, bogus_wb - bogus0,
             pulls - pulls0);
    $display("[%0d] compare hits: %0d held, %0d allocated, %0d GO in the compare cycle", cycle,
             held_hits, alloc_hits, go_bypass_hits);
    if (held_hits == 0 || alloc_hits == 0 || go_bypass_hits == 0) fail("compare path not reached");
    if (bogus_wb - bogus0 != 4) fail("held dirty evict: expected four bogus write-backs");
    if (pulls != pulls0) fail("held dirty evict: write pull sent to the cache");
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    raw_por_n = 1'b0;
    raw_rst_n = 1'b0;
    link_down = 1'b0;
    host_hold = 1'b0;
    host_lat = 30;
    next_id = '0;
    ready_pct = 70;
    go_first_pct = 50;
    flush_auto = 1'b1;
    data_first = 1'b0;
    outstanding = 0;
    reads_done = 0;
    evicts_done = 0;
    pulls = 0;
    bogus_wb = 0;
    good_wb = 0;
    errors_seen = 0;
    snoop_rsps = 0;
    snoop_data = 0;
    comp_acks = 0;
    second_events = 0;
    snoop_give_away = 0;
    foreach (ack_allowed[i]) ack_allowed[i] = 1'b0;
    go_msg = '0;
    data_msg = '0;
    snp_msg = '0;
    c_req = '0;
    c_srsp = '0;
    c_dat = '0;
    $display("tb_cachetrk: Trackers %0d", Trackers);
    repeat (3) @(negedge clk);
    raw_por_n = 1'b1;
    raw_rst_n = 1'b1;
    @(posedge rst_n);
    link_down = 1'b1;
    wait_cycles(5);
    if (flush_req || !drained) fail("flush after reset");
    @(negedge clk);
    link_down = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    $display("tb_cachetrk: scenario %s", scenario);
    unique case (scenario)
      "all": begin
        test_reads();
        test_evictions();
        test_snoops();
        test_conflict();
        test_second_request();
        test_link_down();
      end
      "snoop_data_first": test_snoop_data_first();
      "tag_reuse": test_tag_reuse();
      "held_dirty_evict": test_held_dirty_evict();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

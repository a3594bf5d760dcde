// Memory tracker unit testbench

`timescale 1ns / 1ps

module tb_memtrk
  import jy_pkg::*;
#(
  parameter int unsigned Trackers = 256
);

  localparam int unsigned NumLines = 1024;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned QueueLimit = 16;

  typedef enum int {
    K_READ,
    K_WR_FULL,
    K_WR_HALF,
    K_WR_PTL,
    K_INV
  } kind_e;

  typedef struct {
    kind_e                    kind;
    logic [LineAddrWidth-1:0] addr;
    int                       line;
    logic [LineWidth-1:0]     data;
    logic [LineBytes-1:0]     strb;
    bit                       poison;
    bit                       ax_seen;
    bit                       err_inj;
  } txn_t;

  typedef struct {
    logic [TagWidth-1:0] id;
    longint              due;
  } pending_t;

  typedef struct {
    logic [TagWidth-1:0]      id;
    logic [LineAddrWidth-1:0] addr;
    bit                       user;
  } aw_beat_t;

  typedef struct {
    logic [LineWidth-1:0] data;
    logic [LineBytes-1:0] strb;
    bit                   user;
  } w_beat_t;

  // Clock and resets
  logic clk;
  logic raw_por_n;
  logic raw_rst_n;
  logic por_rst_n;
  logic rst_n;
  logic sticky_we;
  logic port_en;
  logic link_down;
  longint cycle;

  // DUT ports
  logic                    req_valid;
  logic                    req_ready;
  link_msg_t               req_msg;
  logic                    wr_valid;
  logic                    wr_ready;
  link_msg_t               wr_msg;
  logic                    cmp_valid;
  logic                    cmp_ready;
  link_msg_t               cmp_msg;
  logic                    rdata_valid;
  logic                    rdata_ready;
  link_msg_t               rdata_msg;
  logic                    awvalid;
  logic                    awready;
  logic [AxiIdWidth-1:0]   awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    awuser;
  logic                    wvalid;
  logic                    wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic                    wlast;
  logic                    wuser;
  logic                    bvalid;
  logic                    bready;
  logic [AxiIdWidth-1:0]   bid;
  logic [1:0]              bresp;
  logic                    arvalid;
  logic                    arready;
  logic [AxiIdWidth-1:0]   arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rvalid;
  logic                    rready;
  logic [AxiIdWidth-1:0]   rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0]              rresp;
  logic                    rlast;
  logic                    drained;
  proto_events_t           proto_events;

  // Knobs
  int  ar_ready_pct;
  int  aw_ready_pct;
  int  w_ready_pct;
  int  r_valid_pct;
  int  b_valid_pct;
  int  host_ready_pct;
  int  send_pct;
  int  err_pct;
  int  lat_min;
  int  lat_max;
  bit  hold_all;
  bit  hold_id[256];
  bit  gen_enable;
  int  gen_mode;
  int  errors;

  // Host state
  txn_t       txn[256];
  bit         tag_busy[256];
  bit         line_busy[NumLines];
  bit         line_quarantine[NumLines];
  link_msg_t  req_queue[$];
  link_msg_t  wr_queue[$];
  logic [LineWidth-1:0] ref_mem[logic [LineAddrWidth-1:0]];
  bit         ref_poison[logic [LineAddrWidth-1:0]];
  int         outstanding;
  longint     completed;

  // Subordinate state
  logic [LineWidth-1:0] axi_mem[logic [LineAddrWidth-1:0]];
  bit         axi_poison[logic [LineAddrWidth-1:0]];
  pending_t   r_pending[$];
  pending_t   b_pending[$];
  aw_beat_t   aw_beats[$];
  w_beat_t    w_beats[$];
  logic [LineAddrWidth-1:0] r_addr[256];

  // Counters
  longint ar_count;
  longint aw_count;
  longint w_count;
  longint r_count;
  longint b_count;
  int     ev_reuse;
  int     ev_range;
  int     ev_opcode;
  bit     expect_events;

  jy_rst_ctrl u_rst_ctrl (
    .clk_i      (clk),
    .por_rst_ni (raw_por_n),
    .rst_ni     (raw_rst_n),
    .por_rst_no (por_rst_n),
    .func_rst_no(rst_n),
    .sticky_we_o(sticky_we),
    .port_en_o  (port_en)
  );

  jy_memtrk #(
    .Trackers(Trackers)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .port_en_i      (port_en),
    .link_down_i    (link_down),
    .req_valid_i    (req_valid),
    .req_ready_o    (req_ready),
    .req_msg_i      (req_msg),
    .wr_valid_i     (wr_valid),
    .wr_ready_o     (wr_ready),
    .wr_msg_i       (wr_msg),
    .cmp_valid_o    (cmp_valid),
    .cmp_ready_i    (cmp_ready),
    .cmp_msg_o      (cmp_msg),
    .rdata_valid_o  (rdata_valid),
    .rdata_ready_i  (rdata_ready),
    .rdata_msg_o    (rdata_msg),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awuser_o (awuser),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (wready),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wuser_o  (wuser),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bready_o (bready),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(arready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_rvalid_i (rvalid),
    .m_axi_rready_o (rready),
    .m_axi_rid_i    (rid),
    .m_axi_rdata_i  (rdata),
    .m_axi_rresp_i  (rresp),
    .m_axi_rlast_i  (rlast),
    .drained_o      (drained),
    .proto_events_o (proto_events)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Memory contents before any write
  function automatic logic [LineWidth-1:0] init_line(logic [LineAddrWidth-1:0] addr);
    logic [LineWidth-1:0] value;
    for (int i = 0; i < LineWidth / 32; i++) begin
      value[32*i+:32] = 32'h9E37_79B9 * (addr[31:0] + 32'(i)) ^ 32'h5A5A_0000;
    end
    return value;
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_addr(int line);
    return LineAddrWidth'(64'h40_0000 + 64'(line) * 64'd37);
  endfunction

  function automatic logic [LineWidth-1:0] ref_read(logic [LineAddrWidth-1:0] addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : init_line(addr);
  endfunction

  function automatic logic [LineWidth-1:0] merge(logic [LineWidth-1:0] old_line,
                                                 logic [LineWidth-1:0] new_line,
                                                 logic [LineBytes-1:0] strb);
    logic [LineWidth-1:0] result;
    for (int b = 0; b < LineBytes; b++) begin
      result[8*b+:8] = strb[b] ? new_line[8*b+:8] : old_line[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [LineWidth-1:0] random_line();
    logic [LineWidth-1:0] value;
    for (int i = 0; i < LineWidth / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  // Build host messages
  function automatic link_msg_t mem_req(logic [3:0] opcode, logic [TagWidth-1:0] tag,
                                        logic [LineAddrWidth-1:0] addr);
    link_msg_t msg;
    msg = '0;
    msg.hdr.cls = MC_MEM_REQ_RSP;
    msg.hdr.opcode = opcode;
    msg.hdr.tag = tag;
    msg.hdr.addr = addr;
    msg.full = 1'b1;
    msg.be = '1;
    return msg;
  endfunction

  // Create one host transaction on a free tag and a free line
  task automatic generate_one(bit want_write);
    int tag;
    int line;
    int start;
    kind_e kind;
    link_msg_t msg;
    txn_t t;
    tag = -1;
    start = $urandom_range(Trackers - 1, 0);
    for (int i = 0; i < Trackers; i++) begin
      int pick;
      pick = (start + i) % Trackers;
      if (!tag_busy[pick]) begin
        tag = pick;
        break;
      end
    end
    if (tag < 0) return;
    line = -1;
    for (int tries = 0; tries < 16; tries++) begin
      int pick;
      pick = $urandom_range(NumLines - 1, 0);
      if (!line_busy[pick] && !line_quarantine[pick]) begin
        line = pick;
        break;
      end
    end
    if (line < 0) return;
    if (!want_write) kind = (gen_mode == 2 && chance(20)) ? K_INV : K_READ;
    else if (gen_mode < 2) kind = K_WR_FULL;
    else kind = kind_e'($urandom_range(int'(K_WR_PTL), int'(K_WR_FULL)));
    t.kind = kind;
    t.line = line;
    t.addr = line_addr(line);
    t.data = random_line();
    t.strb = '1;
    t.poison = (gen_mode == 2) && chance(10);
    t.ax_seen = 1'b0;
    t.err_inj = 1'b0;
    msg = mem_req(4'(OP_MEM_RD), 8'(tag), t.addr);
    case (kind)
      K_READ: begin
        t.poison = 1'b0;
        req_queue.push_back(msg);
      end
      K_INV: begin
        t.poison = 1'b0;
        msg.hdr.opcode = 4'(OP_MEM_INV);
        req_queue.push_back(msg);
      end
      default: begin
        msg.hdr.cls = MC_MEM_DATA;
        msg.hdr.opcode = 4'(OP_MEM_WR);
        msg.hdr.poison = t.poison;
        msg.data = t.data;
        if (kind == K_WR_HALF) begin
          msg.full = 1'b0;
          msg.hdr.flag = 1'($urandom_range(1, 0));
          t.strb = msg.hdr.flag ? {{32{1'b1}}, {32{1'b0}}} : {{32{1'b0}}, {32{1'b1}}};
          // Bytes outside the half are not carried
          if (msg.hdr.flag) msg.data[255:0] = '0;
          else msg.data[511:256] = '0;
        end else if (kind == K_WR_PTL) begin
          msg.hdr.opcode = 4'(OP_MEM_WR_PTL);
          msg.be_en = 1'b1;
          msg.be = {$urandom, $urandom};
          t.strb = msg.be;
        end
        wr_queue.push_back(msg);
      end
    endcase
    txn[tag] = t;
    tag_busy[tag] = 1'b1;
    line_busy[line] = 1'b1;
    outstanding++;
  endtask

  task automatic release_txn(int tag);
    tag_busy[tag] = 1'b0;
    line_busy[txn[tag].line] = 1'b0;
    outstanding--;
    completed++;
  endtask

  // Forget every host transaction, keeping lines that a lost write may still change
  task automatic abandon_all();
    for (int tag = 0; tag < 256; tag++) begin
      if (tag_busy[tag]) begin
        if (txn[tag].kind != K_READ && txn[tag].kind != K_INV) begin
          line_quarantine[txn[tag].line] = 1'b1;
        end
        line_busy[txn[tag].line] = 1'b0;
        tag_busy[tag] = 1'b0;
      end
    end
    outstanding = 0;
    req_queue.delete();
    wr_queue.delete();
  endtask

  // Host: generate, send and check
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && !u_rst_ctrl.warm_first_q) begin
      req_valid <= 1'b0;
      wr_valid <= 1'b0;
      cmp_ready <= 1'b0;
      rdata_ready <= 1'b0;
    end else begin
      // Check completions
      if (cmp_valid && cmp_ready) begin
        int tag;
        tag = int'(cmp_msg.hdr.tag);
        if (cmp_msg.hdr.cls != MC_MEM_REQ_RSP) fail($sformatf("completion class %0d", cmp_msg.hdr.cls));
        if (!tag_busy[tag]) begin
          fail($sformatf("completion for idle tag %0d", tag));
        end else if (txn[tag].kind == K_INV) begin
          if (cmp_msg.hdr.opcode != 4'(OP_CMP_INV) || cmp_msg.hdr.flag) begin
            fail($sformatf("tag %0d: expected CMP_INV", tag));
          end
          release_txn(tag);
        end else if (txn[tag].kind == K_READ) begin
          fail($sformatf("tag %0d: completion for a read", tag));
        end else begin
          if (cmp_msg.hdr.opcode != 4'(OP_CMP)) fail($sformatf("tag %0d: expected CMP", tag));
          if (!txn[tag].ax_seen) fail($sformatf("tag %0d: CMP before the write reached AXI", tag));
          if (cmp_msg.hdr.flag != txn[tag].err_inj) begin
            fail($sformatf("tag %0d: CMP error flag %0b, expected %0b", tag, cmp_msg.hdr.flag,
                   txn[tag].err_inj));
          end
          if (!txn[tag].err_inj) begin
            ref_mem[txn[tag].addr] = merge(ref_read(txn[tag].addr), txn[tag].data,
                                           txn[tag].strb);
            if (&txn[tag].strb) ref_poison[txn[tag].addr] = txn[tag].poison;
            else if (txn[tag].poison) ref_poison[txn[tag].addr] = 1'b1;
          end
          release_txn(tag);
        end
      end

      if (rdata_valid && rdata_ready) begin
        int tag;
        bit exp_poison;
        tag = int'(rdata_msg.hdr.tag);
        if (rdata_msg.hdr.cls != MC_MEM_DATA || rdata_msg.hdr.opcode != 4'(OP_RD_DATA)) begin
          fail($sformatf("read data header wrong"));
        end
        if (!tag_busy[tag] || txn[tag].kind != K_READ) begin
          fail($sformatf("read data for tag %0d without a read", tag));
        end else begin
          exp_poison = txn[tag].err_inj
                       || (ref_poison.exists(txn[tag].addr) && ref_poison[txn[tag].addr]);
          if (rdata_msg.hdr.poison != exp_poison) begin
            fail($sformatf("tag %0d: poison %0b, expected %0b", tag, rdata_msg.hdr.poison, exp_poison));
          end
          if (!exp_poison && rdata_msg.data != ref_read(txn[tag].addr)) begin
            fail($sformatf("tag %0d: read data mismatch at line %h", tag, txn[tag].addr));
          end
          if (!rdata_msg.full) fail($sformatf("tag %0d: read data not a full line", tag));
          release_txn(tag);
        end
      end

      // Generate ahead of the ports
      if (gen_enable && !link_down) begin
        if (req_queue.size() < QueueLimit) generate_one(1'b0);
        if (gen_mode > 0 && wr_queue.size() < QueueLimit) generate_one(1'b1);
      end

      // Drive requests
      if (req_valid && req_ready) req_valid <= 1'b0;
      if ((!req_valid || req_ready) && req_queue.size() > 0 && !link_down && chance(send_pct)) begin
        req_valid <= 1'b1;
        req_msg <= req_queue.pop_front();
      end
      if (wr_valid && wr_ready) wr_valid <= 1'b0;
      if ((!wr_valid || wr_ready) && wr_queue.size() > 0 && !link_down && chance(send_pct)) begin
        wr_valid <= 1'b1;
        wr_msg <= wr_queue.pop_front();
      end
      if (link_down) begin
        req_valid <= 1'b0;
        wr_valid <= 1'b0;
      end

      cmp_ready <= chance(host_ready_pct);
      rdata_ready <= chance(host_ready_pct);
    end
  end

  // Subordinate: address and data channels
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      aw_beats.delete();
      w_beats.delete();
    end else begin
      if (arvalid && arready) begin
        int tag;
        tag = int'(arid);
        ar_count++;
        if (!tag_busy[tag] || txn[tag].kind != K_READ || txn[tag].ax_seen) begin
          fail($sformatf("unexpected AR id %0d", tag));
        end else begin
          if (araddr != {txn[tag].addr, 6'b0}) fail($sformatf("AR id %0d: address %h", tag, araddr));
          if (arlen != 0 || arsize != 3'd6 || arburst != 2'b01) fail($sformatf("AR id %0d: burst", tag));
          txn[tag].ax_seen = 1'b1;
          txn[tag].err_inj = chance(err_pct);
        end
        r_addr[tag] = araddr[AxiAddrWidth-1:6];
        r_pending.push_back('{id: arid, due: cycle + longint'($urandom_range(lat_max, lat_min))});
      end
      if (awvalid && awready) begin
        aw_count++;
        if (awlen != 0 || awsize != 3'd6 || awburst != 2'b01) fail($sformatf("AW id %0d: burst", awid));
        aw_beats.push_back('{id: awid, addr: awaddr[AxiAddrWidth-1:6], user: awuser});
      end
      if (wvalid && wready) begin
        w_count++;
        if (!wlast) fail($sformatf("W without WLAST"));
        w_beats.push_back('{data: wdata, strb: wstrb, user: wuser});
      end

      // Join AW with W and perform the write
      while (aw_beats.size() > 0 && w_beats.size() > 0) begin
        aw_beat_t aw;
        w_beat_t w;
        int tag;
        bit err;
        aw = aw_beats.pop_front();
        w = w_beats.pop_front();
        tag = int'(aw.id);
        err = chance(err_pct);
        if (!tag_busy[tag] || txn[tag].kind == K_READ || txn[tag].kind == K_INV
            || txn[tag].ax_seen) begin
          fail($sformatf("unexpected AW id %0d", tag));
        end else begin
          if (aw.addr != txn[tag].addr) fail($sformatf("AW id %0d: address %h", tag, aw.addr));
          if (w.strb != txn[tag].strb) fail($sformatf("W id %0d: strobe %h, expected %h", tag, w.strb,
                                              txn[tag].strb));
          if (merge('0, w.data, w.strb) != merge('0, txn[tag].data, txn[tag].strb)) begin
            fail($sformatf("W id %0d: data mismatch", tag));
          end
          if (aw.user != txn[tag].poison || w.user != txn[tag].poison) begin
            fail($sformatf("AW/W id %0d: poison %0b/%0b, expected %0b", tag, aw.user, w.user,
                   txn[tag].poison));
          end
          txn[tag].ax_seen = 1'b1;
          txn[tag].err_inj = err;
        end
        if (!err) begin
          logic [LineWidth-1:0] old_line;
          old_line = axi_mem.exists(aw.addr) ? axi_mem[aw.addr] : init_line(aw.addr);
          axi_mem[aw.addr] = merge(old_line, w.data, w.strb);
          if (&w.strb) axi_poison[aw.addr] = w.user;
          else if (w.user) axi_poison[aw.addr] = 1'b1;
        end
        b_pending.push_back('{id: aw.id, due: cycle + longint'($urandom_range(lat_max, lat_min))});
      end

      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready <= chance(w_ready_pct);
    end
  end

  // Subordinate: responses in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b1;
      r_pending.delete();
      b_pending.delete();
    end else begin
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_count++;
      end
      if ((!rvalid || rready) && chance(r_valid_pct) && !hold_all) begin
        int pick;
        pick = -1;
        for (int i = 0; i < r_pending.size(); i++) begin
          if (r_pending[i].due <= cycle && !hold_id[r_pending[i].id]) begin
            if (pick < 0 || chance(30)) pick = i;
          end
        end
        if (pick >= 0) begin
          logic [TagWidth-1:0] id;
          logic [LineAddrWidth-1:0] addr;
          bit err;
          id = r_pending[pick].id;
          r_pending.delete(pick);
          addr = r_addr[id];
          err = txn[id].err_inj || (axi_poison.exists(addr) && axi_poison[addr]);
          rvalid <= 1'b1;
          rid <= id;
          rdata <= axi_mem.exists(addr) ? axi_mem[addr] : init_line(addr);
          rresp <= err ? ($urandom_range(1, 0) ? 2'b10 : 2'b11) : 2'b00;
          rlast <= 1'b1;
        end
      end

      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_count++;
      end
      if ((!bvalid || bready) && chance(b_valid_pct) && !hold_all) begin
        int pick;
        pick = -1;
        for (int i = 0; i < b_pending.size(); i++) begin
          if (b_pending[i].due <= cycle && !hold_id[b_pending[i].id]) begin
            if (pick < 0 || chance(30)) pick = i;
          end
        end
        if (pick >= 0) begin
          logic [TagWidth-1:0] id;
          id = b_pending[pick].id;
          b_pending.delete(pick);
          bvalid <= 1'b1;
          bid <= id;
          bresp <= txn[id].err_inj ? ($urandom_range(1, 0) ? 2'b10 : 2'b11) : 2'b00;
        end
      end
    end
  end

  // Count logged protocol errors
  always @(posedge clk) begin
    if (rst_n) begin
      if (proto_events.mem_tag_reuse) ev_reuse++;
      if (proto_events.mem_tag_range) ev_range++;
      if (proto_events.mem_unknown_opcode) ev_opcode++;
      if (!expect_events && (proto_events != '0)) fail($sformatf("unexpected protocol event %b",
                                                          proto_events));
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int bound, string what);
    int waited;
    waited = 0;
    while (outstanding != 0 || req_queue.size() != 0 || wr_queue.size() != 0 || req_valid
           || wr_valid) begin
      @(posedge clk);
      waited++;
      if (waited > bound) $fatal(1, "%s: %0d transactions still outstanding", what, outstanding);
    end
    wait_cycles(4);
  endtask

  task automatic set_traffic(int ready_pct, int lat_lo, int lat_hi, int errors);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = ready_pct;
    b_valid_pct = ready_pct;
    host_ready_pct = ready_pct;
    send_pct = ready_pct;
    lat_min = lat_lo;
    lat_max = lat_hi;
    err_pct = errors;
  endtask

  // Send one raw message, bypassing the generator
  task automatic send_raw(bit data_channel, link_msg_t msg);
    if (data_channel) wr_queue.push_back(msg);
    else req_queue.push_back(msg);
  endtask

  task automatic reset_all(int hold_cycles);
    @(negedge clk);
    raw_rst_n = 1'b0;
    wait_cycles(hold_cycles);
    abandon_all();
    @(negedge clk);
    raw_rst_n = 1'b1;
  endtask

  // Directed cases
  task automatic test_basic();
    $display("[%0d] basic: reads, writes, MEM_INV, poison", cycle);
    set_traffic(100, 2, 6, 0);
    gen_enable = 1'b1;
    gen_mode = 2;
    wait_cycles(400);
    gen_enable = 1'b0;
    wait_idle(2000, "basic");
    $display("[%0d] basic: %0d transactions done", cycle, completed);
  endtask

  // A tag reused while its read is in flight is dropped and logged
  task automatic test_reuse();
    link_msg_t msg;
    int first_ar;
    $display("[%0d] tag reuse", cycle);
    set_traffic(100, 2, 2, 0);
    expect_events = 1'b1;
    ev_reuse = 0;
    hold_id[7] = 1'b1;
    txn[7] = '{kind: K_READ, addr: line_addr(3), line: 3, data: '0, strb: '1, poison: 0,
               ax_seen: 0, err_inj: 0};
    tag_busy[7] = 1'b1;
    line_busy[3] = 1'b1;
    outstanding++;
    send_raw(1'b0, mem_req(4'(OP_MEM_RD), 8'd7, line_addr(3)));
    wait_cycles(10);
    first_ar = int'(ar_count);
    send_raw(1'b0, mem_req(4'(OP_MEM_RD), 8'd7, line_addr(5)));
    wait_cycles(4);
    msg = mem_req(4'(OP_MEM_WR), 8'd7, line_addr(6));
    msg.hdr.cls = MC_MEM_DATA;
    send_raw(1'b1, msg);
    wait_cycles(4);
    send_raw(1'b0, mem_req(4'(OP_MEM_INV), 8'd7, line_addr(8)));
    wait_cycles(20);
    if (ev_reuse != 3) fail($sformatf("tag reuse: %0d events, expected 3", ev_reuse));
    if (int'(ar_count) != first_ar || aw_count != w_count) fail($sformatf("tag reuse: request issued"));
    hold_id[7] = 1'b0;
    wait_idle(200, "tag reuse");

    // Same tag on both channels in one cycle: the request wins
    ev_reuse = 0;
    txn[9] = '{kind: K_READ, addr: line_addr(10), line: 10, data: '0, strb: '1, poison: 0,
               ax_seen: 0, err_inj: 0};
    tag_busy[9] = 1'b1;
    line_busy[10] = 1'b1;
    outstanding++;
    msg.hdr.tag = 8'd9;
    send_raw(1'b0, mem_req(4'(OP_MEM_RD), 8'd9, line_addr(10)));
    send_raw(1'b1, msg);
    wait_idle(200, "same-cycle reuse");
    if (ev_reuse != 1) fail($sformatf("same-cycle reuse: %0d events, expected 1", ev_reuse));

    // Unknown opcodes
    ev_opcode = 0;
    send_raw(1'b0, mem_req(4'd9, 8'd1, line_addr(1)));
    wait_cycles(4);
    msg.hdr.opcode = 4'd7;
    send_raw(1'b1, msg);
    wait_cycles(20);
    if (ev_opcode != 2) fail($sformatf("unknown opcode: %0d events, expected 2", ev_opcode));

    // Tags beyond the tracker count
    if (Trackers < 256) begin
      ev_range = 0;
      send_raw(1'b0, mem_req(4'(OP_MEM_RD), 8'(Trackers), line_addr(1)));
      wait_cycles(4);
      msg.hdr.opcode = 4'(OP_MEM_WR);
      msg.hdr.tag = 8'd255;
      send_raw(1'b1, msg);
      wait_cycles(20);
      if (ev_range != 2) fail($sformatf("tag range: %0d events, expected 2", ev_range));
    end
    if (int'(ar_count) != first_ar + 1) fail($sformatf("dropped request reached AXI"));
    expect_events = 1'b0;
  endtask

  // One AR, one AW with W, one R and one B in every cycle
  task automatic test_full_rate();
    longint ar0;
    longint aw0;
    longint w0;
    longint r0;
    longint b0;
    int window;
    $display("[%0d] full rate", cycle);
    set_traffic(100, 4, 4, 0);
    gen_enable = 1'b1;
    gen_mode = 1;
    wait_cycles(60);
    window = 200;
    ar0 = ar_count;
    aw0 = aw_count;
    w0 = w_count;
    r0 = r_count;
    b0 = b_count;
    wait_cycles(window);
    $display("[%0d] full rate: AR %0d AW %0d W %0d R %0d B %0d in %0d cycles", cycle,
             ar_count - ar0, aw_count - aw0, w_count - w0, r_count - r0, b_count - b0, window);
    if (ar_count - ar0 < window || aw_count - aw0 < window || w_count - w0 < window
        || r_count - r0 < window || b_count - b0 < window) begin
      fail($sformatf("full rate not sustained"));
    end
    gen_enable = 1'b0;
    wait_idle(2000, "full rate");
  endtask

  // Every tag in flight at once
  task automatic test_all_in_flight();
    longint ar0;
    $display("[%0d] %0d in flight", cycle, Trackers);
    set_traffic(100, 1, 1, 0);
    hold_all = 1'b1;
    ar0 = ar_count;
    gen_enable = 1'b1;
    gen_mode = 0;
    while (ar_count - ar0 < longint'(Trackers)) begin
      @(posedge clk);
      if (cycle > MaxCycles - 1000) $fatal(1, "all in flight: stuck at %0d", ar_count - ar0);
    end
    gen_enable = 1'b0;
    wait_cycles(10);
    if (ar_count - ar0 != longint'(Trackers)) fail($sformatf("AR count %0d", ar_count - ar0));
    if (outstanding != int'(Trackers)) fail($sformatf("outstanding %0d", outstanding));
    if (drained) fail($sformatf("drained with requests in flight"));
    hold_all = 1'b0;
    set_traffic(70, 1, 30, 0);
    wait_idle(5000, "all in flight");
    if (!drained) fail($sformatf("not drained after completion"));
  endtask

  // Random latency, order, backpressure and errors
  task automatic test_random(int cycles);
    $display("[%0d] random traffic for %0d cycles", cycle, cycles);
    set_traffic(60, 1, 40, 8);
    gen_enable = 1'b1;
    gen_mode = 2;
    wait_cycles(cycles);
    gen_enable = 1'b0;
    wait_idle(10000, "random");
    $display("[%0d] random: %0d transactions done", cycle, completed);
  endtask

  // Link down with requests outstanding
  task automatic test_link_down();
    int waited;
    longint r0;
    $display("[%0d] link down", cycle);
    set_traffic(70, 10, 60, 5);
    gen_enable = 1'b1;
    gen_mode = 2;
    wait_cycles(150);
    gen_enable = 1'b0;
    @(negedge clk);
    link_down = 1'b1;
    r0 = r_count;
    @(posedge clk);
    if (req_ready || wr_ready) fail($sformatf("link down: requests accepted"));
    waited = 0;
    while (!drained) begin
      @(posedge clk);
      if (cmp_valid || rdata_valid) fail($sformatf("link down: completion sent"));
      if (rvalid && !rready) fail($sformatf("link down: R not sunk"));
      if (bvalid && !bready) fail($sformatf("link down: B not sunk"));
      waited++;
      if (waited > 2000) $fatal(1, "link down: not drained");
    end
    $display("[%0d] link down: drained, %0d R beats sunk", cycle, r_count - r0);
    abandon_all();
    wait_cycles(5);
    @(negedge clk);
    link_down = 1'b0;
    test_random(300);
  endtask

  // Reset alone in mid-traffic, then a request in the first cycle after
  task automatic test_reset();
    int first_cycle;
    $display("[%0d] reset in mid-traffic", cycle);
    set_traffic(70, 5, 40, 5);
    gen_enable = 1'b1;
    gen_mode = 2;
    wait_cycles(200);
    gen_enable = 1'b0;
    reset_all(5);
    txn[1] = '{kind: K_READ, addr: line_addr(2), line: 2, data: '0, strb: '1, poison: 0,
               ax_seen: 0, err_inj: 0};
    tag_busy[1] = 1'b1;
    line_busy[2] = 1'b1;
    outstanding++;
    send_raw(1'b0, mem_req(4'(OP_MEM_RD), 8'd1, line_addr(2)));
    send_pct = 100;
    @(posedge rst_n);
    #0.1;
    if (!(req_valid && req_ready)) fail($sformatf("reset: first request not taken at once"));
    wait_idle(500, "after reset");
    test_random(300);
  endtask

  initial begin
    cycle = 0;
    raw_por_n = 1'b0;
    raw_rst_n = 1'b0;
    link_down = 1'b0;
    hold_all = 1'b0;
    gen_enable = 1'b0;
    gen_mode = 2;
    expect_events = 1'b0;
    outstanding = 0;
    errors = 0;
    completed = 0;
    ar_count = 0;
    aw_count = 0;
    w_count = 0;
    r_count = 0;
    b_count = 0;
    ev_reuse = 0;
    ev_range = 0;
    ev_opcode = 0;
    foreach (hold_id[i]) hold_id[i] = 1'b0;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    foreach (line_busy[i]) line_busy[i] = 1'b0;
    foreach (line_quarantine[i]) line_quarantine[i] = 1'b0;
    set_traffic(100, 1, 1, 0);
    req_msg = '0;
    wr_msg = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    bid = '0;
    bresp = '0;
    $display("tb_memtrk: Trackers %0d", Trackers);
    wait_cycles(5);
    @(negedge clk);
    raw_por_n = 1'b1;
    raw_rst_n = 1'b1;
    @(posedge rst_n);
    wait_cycles(2);

    test_basic();
    test_reuse();
    test_full_rate();
    test_all_in_flight();
    test_random(3000);
    test_link_down();
    test_reset();
    if (!drained) fail($sformatf("not drained at the end"));
    $display("[%0d] %0d transactions completed", cycle, completed);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

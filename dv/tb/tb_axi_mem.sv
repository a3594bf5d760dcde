// AXI4 memory model

module tb_axi_mem
  import jy_pkg::*;
  import tb_model_pkg::*;
  import tb_random_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  longint                  cycle_i,

  input  logic                    awvalid_i,
  output logic                    awready_o,
  input  logic [AxiIdWidth-1:0]   awid_i,
  input  logic [AxiAddrWidth-1:0] awaddr_i,
  input  logic [7:0]              awlen_i,
  input  logic [2:0]              awsize_i,
  input  logic [1:0]              awburst_i,
  input  logic                    awuser_i,

  input  logic                    wvalid_i,
  output logic                    wready_o,
  input  logic [AxiDataWidth-1:0] wdata_i,
  input  logic [AxiStrbWidth-1:0] wstrb_i,
  input  logic                    wlast_i,
  input  logic                    wuser_i,

  output logic                    bvalid_o,
  input  logic                    bready_i,
  output logic [AxiIdWidth-1:0]   bid_o,
  output logic [1:0]              bresp_o,

  input  logic                    arvalid_i,
  output logic                    arready_o,
  input  logic [AxiIdWidth-1:0]   arid_i,
  input  logic [AxiAddrWidth-1:0] araddr_i,
  input  logic [7:0]              arlen_i,
  input  logic [2:0]              arsize_i,
  input  logic [1:0]              arburst_i,

  output logic                    rvalid_o,
  input  logic                    rready_i,
  output logic [AxiIdWidth-1:0]   rid_o,
  output logic [AxiDataWidth-1:0] rdata_o,
  output logic [1:0]              rresp_o,
  output logic                    rlast_o
);

  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic                    user;
    logic [1:0]              resp;
    longint                  due;
  } request_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    user;
  } write_data_t;

  // Settings, written by the testbench top; declaration values take effect before its initial block runs
  int unsigned latency = 20;
  int unsigned ready_stall_percent = 0;
  int unsigned valid_stall_percent = 0;
  bit          out_of_order = 1'b1;

  // Backing store, indexed by line address
  logic [AxiDataWidth-1:0] store[longint];
  bit                      poisoned[longint];

  request_t    reads[$];
  request_t    writes_addr[$];
  write_data_t writes_data[$];
  request_t    write_resps[$];
  bit          read_busy[256];
  bit          write_busy[256];
  longint      reads_done = 0;
  longint      writes_done = 0;
  tb_random    random = new($sformatf("%m"));

  function automatic logic [AxiDataWidth-1:0] read_line(longint line);
    logic [AxiDataWidth-1:0] data;
    bit   [AxiDataWidth-1:0] fresh;
    if (store.exists(line)) return store[line];
    jy_mem_default(line, fresh);
    data = fresh;
    return data;
  endfunction

  // Pick a response that is due, at random when out of order
  function automatic int pick_due(ref request_t queue[$]);
    int candidates[$];
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].due <= cycle_i) begin
        candidates.push_back(i);
        if (!out_of_order) break;
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[random.upto(candidates.size() - 1)];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes_addr.delete();
      writes_data.delete();
      write_resps.delete();
      for (int i = 0; i < 256; i++) begin
        read_busy[i] = 1'b0;
        write_busy[i] = 1'b0;
      end
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      rvalid_o <= 1'b0;
      bvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
    end else begin
      // Take read addresses
      if (arvalid_i && arready_o) begin
        request_t request;
        jy_dev_ar(cycle_i, int'(arid_i), longint'(araddr_i), int'(arlen_i), int'(arsize_i), int'(arburst_i));
        if (read_busy[arid_i] || write_busy[arid_i]) begin
          $error("axi: AR id %0h reused while outstanding", arid_i);
        end
        read_busy[arid_i] = 1'b1;
        request.id = arid_i;
        request.addr = araddr_i;
        request.user = 1'b0;
        request.resp = 2'(jy_mem_resp(0, int'(arid_i), longint'(araddr_i)));

        // R has no poison of its own, so a poisoned line reads as SLVERR
        if (poisoned.exists(longint'(araddr_i >> 6)) && poisoned[longint'(araddr_i >> 6)]) begin
          request.resp = AxiRespSlvErr;
        end
        request.due = cycle_i + latency;
        reads.push_back(request);
      end

      // Take write addresses and data
      if (awvalid_i && awready_o) begin
        request_t request;
        jy_dev_aw(cycle_i, int'(awid_i), longint'(awaddr_i), int'(awlen_i), int'(awsize_i), int'(awburst_i),
                  int'(awuser_i));
        if (read_busy[awid_i] || write_busy[awid_i]) begin
          $error("axi: AW id %0h reused while outstanding", awid_i);
        end
        write_busy[awid_i] = 1'b1;
        request.id = awid_i;
        request.addr = awaddr_i;
        request.user = awuser_i;
        request.resp = 2'(jy_mem_resp(1, int'(awid_i), longint'(awaddr_i)));
        request.due = 0;
        writes_addr.push_back(request);
      end
      if (wvalid_i && wready_o) begin
        write_data_t beat;
        jy_dev_w(cycle_i, wdata_i, wstrb_i, int'(wlast_i), int'(wuser_i));
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.user = wuser_i;
        writes_data.push_back(beat);
      end

      // Apply paired writes to the store
      while (writes_addr.size() > 0 && writes_data.size() > 0) begin
        request_t                request;
        write_data_t             beat;
        longint                  line;
        logic [AxiDataWidth-1:0] old_data;
        request = writes_addr.pop_front();
        beat = writes_data.pop_front();
        line = longint'(request.addr >> 6);
        if (request.resp == AxiRespOkay) begin
          old_data = read_line(line);
          for (int b = 0; b < AxiStrbWidth; b++) begin
            if (beat.strb[b]) old_data[8*b+:8] = beat.data[8*b+:8];
          end
          store[line] = old_data;
          poisoned[line] = beat.user || (poisoned.exists(line) && poisoned[line] && beat.strb != '1);
        end
        request.due = cycle_i + latency;
        write_resps.push_back(request);
      end

      // Retire read data
      if (rvalid_o && rready_i) begin
        jy_dev_r(cycle_i, int'(rid_o), rdata_o, int'(rresp_o));
        read_busy[rid_o] = 1'b0;
        rvalid_o <= 1'b0;
        reads_done++;
      end
      if (!rvalid_o || rready_i) begin
        int index;
        index = pick_due(reads);
        if (index >= 0 && random.upto(99) >= valid_stall_percent) begin
          rvalid_o <= 1'b1;
          rid_o <= reads[index].id;
          rresp_o <= reads[index].resp;
          rlast_o <= 1'b1;
          rdata_o <= (reads[index].resp == AxiRespOkay) ? read_line(longint'(reads[index].addr >> 6))
                                                         : {16{32'hdead_beef}};
          reads.delete(index);
        end
      end

      // Retire write responses
      if (bvalid_o && bready_i) begin
        jy_dev_b(cycle_i, int'(bid_o), int'(bresp_o));
        write_busy[bid_o] = 1'b0;
        bvalid_o <= 1'b0;
        writes_done++;
      end
      if (!bvalid_o || bready_i) begin
        int index;
        index = pick_due(write_resps);
        if (index >= 0 && random.upto(99) >= valid_stall_percent) begin
          bvalid_o <= 1'b1;
          bid_o <= write_resps[index].id;
          bresp_o <= write_resps[index].resp;
          write_resps.delete(index);
        end
      end

      // Draw ready for the next cycle
      arready_o <= random.upto(99) >= ready_stall_percent;
      awready_o <= random.upto(99) >= ready_stall_percent;
      wready_o <= random.upto(99) >= ready_stall_percent;
    end
  end

  // Manager obligations
  property stable_while_stalled(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni)
    valid && !ready |=> valid && $stable(payload);
  endproperty

  assert property (stable_while_stalled(arvalid_i, arready_o,
                   1024'({arid_i, araddr_i, arlen_i, arsize_i, arburst_i})))
    else $error("axi: AR dropped or changed while stalled");
  assert property (stable_while_stalled(awvalid_i, awready_o,
                   1024'({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awuser_i})))
    else $error("axi: AW dropped or changed while stalled");
  assert property (stable_while_stalled(wvalid_i, wready_o, 1024'({wdata_i, wstrb_i, wlast_i, wuser_i})))
    else $error("axi: W dropped or changed while stalled");

  // One beat of one line per request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_i |-> arlen_i == 0 && arsize_i == AxiSizeLine && arburst_i == AxiBurstIncr
                                 && araddr_i[5:0] == 0)
    else $error("axi: AR is not one aligned line");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_i |-> awlen_i == 0 && awsize_i == AxiSizeLine && awburst_i == AxiBurstIncr
                                 && awaddr_i[5:0] == 0)
    else $error("axi: AW is not one aligned line");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> wlast_i)
    else $error("axi: W without WLAST");

  // Known control outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !$isunknown({arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}))
    else $error("axi: unknown control output");

endmodule

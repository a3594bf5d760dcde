// Received message field checks of the link layer receive decode

`timescale 1ns / 1ps

module tb_llctl_fields
  import jy_pkg::*;
#(
  parameter role_e Role    = ROLE_DEVICE,
  parameter bit    CacheEn = 1'b1
);

  localparam int unsigned MsgPositions = MaxMsgsPerFlit;
  localparam int unsigned TimeoutCycles = 200000;

  // Fields of a message
  typedef enum int unsigned {
    F_ID,
    F_POISON,
    F_FLAG,
    F_ADDR
  } field_e;

  logic                                              clk_i;
  logic                                              rst_ni;
  logic                                              flit_valid;
  logic          [   FlitWidth-1:0]                  flit;
  logic                                              good;
  logic                                              retryable_good;
  logic                                              accept;
  logic                                              crc_error;
  logic                                              retry_valid;
  logic          [   SlotWidth-1:0]                  retry_slot;
  logic                                              init_rcvd;
  logic                                              wrap_valid;
  logic          [    SeqWidth-1:0]                  wrap;
  logic          [             3:0]                  version;
  logic                                              ack_valid;
  logic          [    AckWidth-1:0]                  ack_count;
  logic                                              credit_valid;
  logic          [  NumClasses-1:0][CreditWidth-1:0] credit;
  logic                                              up_valid;
  logic          [PayloadWidth-1:0]                  up_payload;
  logic                                              up_all_data;
  logic          [   OwedWidth-1:0]                  up_owed;
  logic                                              class_absent;
  logic                                              crc_event;
  uncorr_event_t                                     uncorr;

  int unsigned                                       failures = 0;
  int unsigned                                       refused_count = 0;
  int unsigned                                       passed_count = 0;

  initial clk_i = 1'b0;
  always #1 clk_i = !clk_i;

  jy_llctl_rx #(
    .Role   (Role),
    .CacheEn(CacheEn)
  ) u_rx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (1'b0),
    .enable_i        (1'b1),
    .init_only_i     (1'b0),
    .flit_valid_i    (flit_valid),
    .flit_i          (flit),
    .discard_i       (1'b0),
    .ack_room_i      (SeqCountWidth'(255)),
    .good_o          (good),
    .retryable_good_o(retryable_good),
    .accept_o        (accept),
    .crc_error_o     (crc_error),
    .retry_valid_o   (retry_valid),
    .retry_slot_o    (retry_slot),
    .init_rcvd_o     (init_rcvd),
    .wrap_valid_o    (wrap_valid),
    .wrap_o          (wrap),
    .version_o       (version),
    .ack_valid_o     (ack_valid),
    .ack_count_o     (ack_count),
    .credit_valid_o  (credit_valid),
    .credit_o        (credit),
    .up_valid_o      (up_valid),
    .up_payload_o    (up_payload),
    .up_all_data_o   (up_all_data),
    .up_owed_o       (up_owed),
    .class_absent_o  (class_absent),
    .crc_event_o     (crc_event),
    .uncorr_event_o  (uncorr)
  );

  // Stop a run that hangs
  initial begin
    repeat (TimeoutCycles) @(posedge clk_i);
    $fatal(1, "tb_llctl_fields: watchdog after %0d cycles", TimeoutCycles);
  end

  function automatic string class_name(msg_class_e cls);
    unique case (cls)
      MC_CACHE_REQ: return "Cache Req";
      MC_CACHE_RSP: return "Cache Rsp";
      MC_CACHE_DATA: return "Cache Data";
      MC_MEM_REQ_RSP: return "Mem Req_Rsp";
      MC_MEM_DATA: return "Mem Data";
      default: return "none";
    endcase
  endfunction

  // Largest opcode assigned in the direction this end receives
  function automatic int unsigned last_opcode(msg_class_e cls);
    if (Role == ROLE_HOST) begin
      unique case (cls)
        MC_CACHE_REQ: return 3;
        MC_CACHE_RSP: return 4;
        MC_CACHE_DATA: return 1;
        MC_MEM_REQ_RSP: return 1;
        default: return 0;
      endcase
    end
    unique case (cls)
      MC_CACHE_REQ: return 1;
      MC_CACHE_RSP: return 4;
      MC_CACHE_DATA: return 0;
      default: return 1;
    endcase
  endfunction

  // Opcodes are checked for every class of the host role, and for the cache classes of the device
  function automatic bit opcode_checked(msg_class_e cls);
    if (!CacheEn && cls <= MC_CACHE_DATA) return 1'b0;
    return (Role == ROLE_HOST) || (cls <= MC_CACHE_DATA);
  endfunction

  // Fields that a host to device message leaves at zero
  function automatic bit field_zero(msg_class_e cls, field_e field, logic sz);
    if (Role == ROLE_HOST || (!CacheEn && cls <= MC_CACHE_DATA)) return 1'b0;
    unique case (cls)
      MC_CACHE_REQ, MC_MEM_REQ_RSP: return field inside {F_ID, F_POISON, F_FLAG};
      MC_CACHE_RSP: return field inside {F_POISON, F_FLAG, F_ADDR};
      MC_CACHE_DATA: return field inside {F_ID, F_FLAG, F_ADDR};
      default: return (field == F_ID) || (field == F_FLAG && sz);
    endcase
  endfunction

  // Cache Data always carries 64 bytes to the device
  function automatic bit size_refused(msg_class_e cls, logic sz);
    return (Role == ROLE_DEVICE) && CacheEn && (cls == MC_CACHE_DATA) && !sz;
  endfunction

  // A legal message with random values in the fields it uses
  function automatic msg_t legal_msg(msg_class_e cls, logic sz);
    msg_t msg;
    msg = '0;
    msg.cls = cls;
    msg.opcode = OpcodeWidth'($urandom_range(last_opcode(cls)));
    msg.tag = TagWidth'($urandom);
    if (!field_zero(cls, F_ID, sz)) msg.id = IdWidth'($urandom);
    if (!field_zero(cls, F_POISON, sz)) msg.poison = 1'($urandom);
    if (!field_zero(cls, F_FLAG, sz)) msg.flag = 1'($urandom);
    if (!field_zero(cls, F_ADDR, sz)) msg.addr = {$urandom, $urandom};
    return msg;
  endfunction

  // Set one field to a value that is not zero
  function automatic msg_t set_field(msg_t msg, field_e field, int unsigned variant);
    unique case (field)
      F_ID:
      msg.id = (variant == 0) ? IdWidth'(1) : (variant == 1) ? {1'b1, 7'd0} :
                     IdWidth'($urandom_range(255, 1));
      F_POISON: msg.poison = 1'b1;
      F_FLAG: msg.flag = 1'b1;
      default: begin
        msg.addr = (variant == 0) ? LineAddrWidth'(1) : (variant == 1) ? {1'b1, 38'd0} :
                   {$urandom, $urandom};
        if (msg.addr == '0) msg.addr = LineAddrWidth'(1);
      end
    endcase
    return msg;
  endfunction

  // Send one flit with the plain CRC and wait for its outcome
  task automatic send(logic [PayloadWidth-1:0] payload, output uncorr_event_t event_seen,
                      output logic passed_on, output logic absent);
    @(negedge clk_i);
    flit_valid = 1'b1;
    flit = {crc16(payload), payload};
    @(negedge clk_i);
    flit_valid = 1'b0;
    event_seen = uncorr;
    passed_on = up_valid || ack_valid || credit_valid;
    absent = class_absent;
  endtask

  // Finish the chunks that a passed flit left owed
  task automatic finish_owed();
    uncorr_event_t event_seen;
    logic passed_on;
    logic absent;
    while (u_rx.owed_q != '0) begin
      logic [PayloadWidth-1:0] payload;
      payload = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      if (u_rx.owed_q < OwedWidth'(SlotsPerFlit)) begin
        flit_hdr_t header;
        header = '0;
        for (int s = 1; s < SlotsPerFlit; s++) begin
          header.fmt[s] = (s <= int'(u_rx.owed_q)) ? SF_DATA : SF_EMPTY;
          if (s > int'(u_rx.owed_q)) payload[s*SlotWidth+:SlotWidth] = '0;
        end
        payload[SlotWidth-1:0] = SlotWidth'(header);
      end
      send(payload, event_seen, passed_on, absent);
      if (event_seen.valid) begin
        failures++;
        $error("tb_llctl_fields: chunk flit refused with cause %0d", event_seen.cause);
        return;
      end
    end
  endtask

  // Place messages at positions of a protocol flit, with the chunks of any data message after it
  function automatic logic [PayloadWidth-1:0] build_flit(
    msg_t msgs[MsgPositions], logic [MsgPositions-1:0] present, logic sz);
    logic [PayloadWidth-1:0] payload;
    flit_hdr_t header;
    int unsigned owed;
    payload = '0;
    header = '0;
    header.sz = sz;
    owed = 0;
    if (present[0]) begin
      header.fmt[0] = SF_MSG;
      payload[SlotWidth-1:FlitHdrWidth] = msgs[0];
      if (class_has_data(msgs[0].cls)) owed += sz ? 4 : 2;
    end
    for (int s = 1; s < SlotsPerFlit; s++) begin
      if (owed != 0) begin
        header.fmt[s] = SF_DATA;
        payload[s*SlotWidth+:SlotWidth] = {$urandom, $urandom, $urandom, $urandom};
        owed--;
      end else if (present[2*s-1] || present[2*s]) begin
        header.fmt[s] = SF_MSG;
        for (int h = 0; h < MsgsPerSlot; h++) begin
          if (present[2*s-1+h]) begin
            payload[s*SlotWidth+h*MsgWidth+:MsgWidth] = msgs[2*s-1+h];
            if (class_has_data(msgs[2*s-1+h].cls)) owed += sz ? 4 : 2;
          end
        end
      end
    end
    payload[FlitHdrWidth-1:0] = header;
    return payload;
  endfunction

  // Send one message alone and check its outcome
  task automatic check_one(msg_t msg, int unsigned position, logic sz, bit expect_refused,
                           string what);
    msg_t msgs[MsgPositions];
    logic [MsgPositions-1:0] present;
    uncorr_event_t event_seen;
    logic passed_on;
    logic absent;
    bit expect_absent;
    foreach (msgs[p]) msgs[p] = '0;
    msgs[position] = msg;
    present = MsgPositions'(1) << position;
    send(build_flit(msgs, present, sz), event_seen, passed_on, absent);
    expect_absent = !CacheEn && (msg.cls <= MC_CACHE_DATA) && !expect_refused;
    if (expect_refused) begin
      refused_count++;
      if (!event_seen.valid || event_seen.cause != UE_MSG_FIELD ||
          event_seen.info != msg[31:0] || passed_on) begin
        failures++;
        $error(
          "tb_llctl_fields: %s %s at position %0d: event %0b cause %0d info %h passed %0b, expected UE_MSG_FIELD info %h and nothing passed",
          class_name(msg.cls), what, position, event_seen.valid, event_seen.cause, event_seen.info,
          passed_on, msg[31:0]);
      end
    end else begin
      passed_count++;
      if (event_seen.valid || !passed_on || absent != expect_absent) begin
        failures++;
        $error(
          "tb_llctl_fields: %s %s at position %0d: event %0b cause %0d passed %0b absent %0b, expected it to pass",
          class_name(msg.cls), what, position, event_seen.valid, event_seen.cause, passed_on,
          absent);
      end
      finish_owed();
    end
  endtask

  // Every opcode of every class
  task automatic check_opcodes();
    int unsigned position;
    position = 0;
    for (int c = 1; c <= NumClasses; c++) begin
      msg_class_e cls;
      cls = msg_class_e'(c);
      for (int op = 0; op < (1 << OpcodeWidth); op++) begin
        msg_t msg;
        bit   refused;
        logic sz;
        sz = (cls == MC_CACHE_DATA) ? 1'b1 : 1'($urandom);
        msg = legal_msg(cls, sz);
        msg.opcode = OpcodeWidth'(op);
        refused = opcode_checked(cls) && (op > int'(last_opcode(cls)));
        check_one(msg, position, sz, refused, $sformatf("opcode %0d", op));
        position = (position + 1) % MsgPositions;
      end
    end
  endtask

  // Every field of every class, in three values that are not zero
  task automatic check_fields();
    int unsigned position;
    position = 3;
    for (int c = 1; c <= NumClasses; c++) begin
      msg_class_e cls;
      cls = msg_class_e'(c);
      for (int f = F_ID; f <= F_ADDR; f++) begin
        for (int sz = 0; sz < 2; sz++) begin
          for (int variant = 0; variant < 3; variant++) begin
            msg_t   msg;
            field_e field;
            field = field_e'(f);
            msg   = set_field(legal_msg(cls, 1'(sz)), field, variant);
            check_one(msg, position, 1'(sz), field_zero(cls, field, 1'(sz)) || size_refused(
                      cls, 1'(sz)), $sformatf("field %s sz %0d value %0d", field.name(), sz, variant
                      ));
            position = (position + 1) % MsgPositions;
          end
        end
      end
    end
  endtask

  // Both sizes of every class
  task automatic check_sizes();
    for (int c = 1; c <= NumClasses; c++) begin
      for (int sz = 0; sz < 2; sz++) begin
        for (int position = 0; position < MsgPositions; position++) begin
          check_one(legal_msg(msg_class_e'(c), 1'(sz)), position, 1'(sz), size_refused(
                    msg_class_e'(c), 1'(sz)), $sformatf("sz %0d", sz));
        end
      end
    end
  endtask

  // Several refused messages in one flit log the first in message order
  task automatic check_first_logged();
    msg_t msgs[MsgPositions];
    logic [MsgPositions-1:0] present;
    uncorr_event_t event_seen;
    logic passed_on;
    logic absent;
    int unsigned first;
    if (Role == ROLE_HOST || !CacheEn) return;
    for (int trial = 0; trial < 40; trial++) begin
      present = '0;
      first   = $urandom_range(MsgPositions - 1);

      // Alternate the header classes, so no class passes four messages
      for (int p = 0; p < MsgPositions; p++) begin
        msgs[p] = legal_msg((p % 2 == 0) ? MC_CACHE_REQ : MC_CACHE_RSP, 1'b0);
        present[p] = (p == first) || $urandom_range(1);
        if (p == first || (p > first && $urandom_range(1))) begin
          msgs[p].opcode = OpcodeWidth'($urandom_range(15, last_opcode(msgs[p].cls) + 1));
        end
      end
      send(build_flit(msgs, present, 1'b0), event_seen, passed_on, absent);
      refused_count++;
      if (!event_seen.valid || event_seen.cause != UE_MSG_FIELD ||
          event_seen.info != msgs[first][31:0] || passed_on) begin
        failures++;
        $error(
          "tb_llctl_fields: flit with positions %b refused from %0d gave cause %0d info %h, expected info %h",
          present, first, event_seen.cause, event_seen.info, msgs[first][31:0]);
      end
    end
  endtask

  // A malformed flit keeps its own cause when a message is also refused
  task automatic check_malformed_first();
    msg_t msgs[MsgPositions];
    logic [PayloadWidth-1:0] payload;
    uncorr_event_t event_seen;
    logic passed_on;
    logic absent;
    if (Role == ROLE_HOST || !CacheEn) return;
    foreach (msgs[p]) msgs[p] = '0;
    msgs[1] = legal_msg(MC_CACHE_DATA, 1'b0);
    msgs[1].opcode = OpcodeWidth'(5);
    payload = build_flit(msgs, MsgPositions'(2), 1'b0);
    payload[63] = 1'b1;
    send(payload, event_seen, passed_on, absent);
    if (!event_seen.valid || event_seen.cause != UE_MALFORMED || passed_on) begin
      failures++;
      $error("tb_llctl_fields: malformed flit with a refused message gave cause %0d",
             event_seen.cause);
    end
  endtask

  initial begin
    init_slot_t init;
    uncorr_event_t event_seen;
    logic passed_on;
    logic absent;
    flit_valid = 1'b0;
    flit = '0;
    rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;

    // Start the session with INIT.Param
    init = '0;
    init.ftype = 1'b1;
    init.ctype = CT_INIT;
    init.subtype = InitSubParam;
    init.marker = CtlMarker;
    init.version = LinkVersion;
    init.wrap = SeqWidth'(255);
    send(PayloadWidth'(init), event_seen, passed_on, absent);
    if (event_seen.valid || !init_rcvd) $fatal(1, "tb_llctl_fields: INIT.Param not taken");

    $display("tb_llctl_fields: role %0d, cache classes %0b", Role, CacheEn);
    check_opcodes();
    $display("tb_llctl_fields: opcodes done, %0d refused, %0d passed", refused_count, passed_count);
    check_fields();
    $display("tb_llctl_fields: unused fields done, %0d refused, %0d passed", refused_count,
             passed_count);
    check_sizes();
    $display("tb_llctl_fields: sizes done, %0d refused, %0d passed", refused_count, passed_count);
    check_first_logged();
    check_malformed_first();
    $display("tb_llctl_fields: %0d flits refused, %0d passed", refused_count, passed_count);
    if (failures != 0) $fatal(1, "tb_llctl_fields: %0d failures", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Host agent on the far end's class ports

module tb_host_agent
  import jy_pkg::*;
  import tb_model_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  longint                      cycle_i,
  input  logic                        link_down_i,

  output logic      [NumClasses-1:0]  tx_valid_o,
  input  logic      [NumClasses-1:0]  tx_ready_i,
  output link_msg_t [NumClasses-1:0]  tx_msg_o,

  input  logic      [NumClasses-1:0]  rx_valid_i,
  output logic      [NumClasses-1:0]  rx_ready_o,
  input  link_msg_t [NumClasses-1:0]  rx_msg_i
);

  longint sent[NumClasses];
  longint received[NumClasses];

  initial begin
    for (int c = 0; c < NumClasses; c++) begin
      sent[c] = 0;
      received[c] = 0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_o <= '0;
      tx_msg_o <= '0;
      rx_ready_o <= '0;
    end else begin
      jy_model_tick(cycle_i, int'(!link_down_i));

      for (int c = 0; c < NumClasses; c++) begin
        // Deliver received messages to the model
        if (rx_valid_i[c] && rx_ready_o[c]) begin
          jy_host_recv(c, cycle_i, rx_msg_i[c].hdr, rx_msg_i[c].full, rx_msg_i[c].be_en, rx_msg_i[c].be,
                       rx_msg_i[c].data);
          received[c]++;
        end

        // Offer the next message of each class
        if (tx_valid_o[c] && tx_ready_i[c]) begin
          jy_host_sent(c, cycle_i);
          sent[c]++;
        end
        if (!tx_valid_o[c] || tx_ready_i[c]) begin
          bit [63:0]  hdr;
          bit         full;
          bit         be_en;
          bit [63:0]  be;
          bit [511:0] data;
          if (!link_down_i && jy_host_pull(c, hdr, full, be_en, be, data) != 0) begin
            tx_valid_o[c] <= 1'b1;
            tx_msg_o[c].hdr <= msg_t'(hdr);
            tx_msg_o[c].full <= full;
            tx_msg_o[c].be_en <= be_en;
            tx_msg_o[c].be <= be;
            tx_msg_o[c].data <= data;
          end else begin
            tx_valid_o[c] <= 1'b0;
          end
        end

        // The host sinks responses at once and may stall only device requests
        rx_ready_o[c] <= jy_host_rx_stall(c) == 0;
      end
    end
  end

  // Far-end port obligations
  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rx_valid_i[c] && !rx_ready_o[c] |=> rx_valid_i[c] && $stable(rx_msg_i[c]))
      else $error("host: receive class %0d dropped or changed while stalled", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rx_valid_i[c], tx_ready_i[c]}))
      else $error("host: unknown handshake on class %0d", c);
  end

endmodule

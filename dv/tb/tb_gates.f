+define+JY_DUT=tb_gates_dut
+define+JY_NETLIST_DUT
-f ${JY_ROOT}/dv/tb/tb_layout.f
${JY_ROOT}/dv/tb/tb_gates_dut.sv
${JY_ROOT}/dv/tb/tb_x_start.sv
${JY_GATES_NETLIST}
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v

+define+HSK_TB_NODE=hsk_gate_node#(.Node(n))
-f dv/tb.f
dv/gate/fakeram7_models.sv
dv/gate/hsk_gate_node.sv

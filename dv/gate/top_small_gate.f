--timescale 1ps/1fs
-Wno-SPECIFYIGN
rtl/pkg/dzh_pkg.sv
rtl/pkg/dzh_regs_pkg.sv
build/gate/dzh_t2t_small.v
dv/gate/fakeram7_models.v
dv/gate/dzh_asap7_seq.v
dv/top/dzh_tb_pkg.sv
dv/top/dzh_ref_pkg.sv
dv/top/dzh_serdes_rx_bfm.sv
dv/top/dzh_serdes_tx_mon.sv
dv/top/dzh_axil_bfm.sv
dv/top/dzh_axis_sink.sv
dv/top/dzh_axis_source.sv
dv/top/dzh_tcp_peer.sv
+incdir+dv/top
dv/top/dzh_top_tb.sv
$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v

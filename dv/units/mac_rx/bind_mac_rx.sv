module bind_mac_rx;
  bind dzh_mac_rx dzh_mac_rx_chk u_chk (
      .clk       (clk),
      .rst       (rst),
      .line_beat (line.beat),
      .frame_beat(frame.beat),
      .verdict   (frame.verdict),
      .settle    (frame.settle),
      .in_frame  (in_frame)
  );
endmodule

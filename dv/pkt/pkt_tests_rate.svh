  // ---------------------------------------------------------------- SUSTAINED RATE
  // Every port sends packets of one length back to back to the next port, so each output has
  // exactly one source, and every line card takes a beat each cycle. Packet bytes delivered per
  // output are counted over a window after a warm-up. The window is sampled at the falling
  // edge, where each handshake seen is the one the next rising edge completes.
  localparam real CLOCK_GHZ = 0.45;
  localparam real PORT_GBPS = 50.0;  // required packet rate of a port over a short window
  localparam real FIGURE_GBPS = 50.6;  // the interface figure for 113 bytes over FIGURE_WINDOW
  localparam int FIGURE_WINDOW = 60000;
  localparam int RATE_WARMUP = 4000;
  localparam int RATE_BACKLOG = 4;  // packets kept queued ahead of each port

  function automatic real gbps(longint bytes, int cycles);
    return real'(bytes) * 8.0 * CLOCK_GHZ / real'(cycles);
  endfunction

  task automatic test_rate(test_result result);
    int length = 113;
    int window = scaled(20000);
    longint offered[P];  // cycles with tvalid high
    longint taken[P];  // beats taken at ingress
    longint bytes_out[P];
    longint not_ready = 0;  // egress cycles with tready low
    real slowest;
    real mean = 0.0;
    real in_slowest;
    real in_mean = 0.0;
    real floor_gbps;
    int slowest_port = 0;
    void'($value$plusargs("length=%d", length));
    void'($value$plusargs("window=%d", window));
    floor_gbps = window >= FIGURE_WINDOW && length == 113 ? FIGURE_GBPS : PORT_GBPS;
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) begin
      offered[p] = 0;
      taken[p] = 0;
      bytes_out[p] = 0;
    end

    // warm-up and window
    for (int c = 0; c < RATE_WARMUP + window; c++) begin
      @(negedge clk);
      for (int p = 0; p < P; p++)
        while (pkt_line_backlog(p) < RATE_BACKLOG) void'(pkt_send(p, (p + 1) % P, 0, length, FAULT_NONE));
      if (c < RATE_WARMUP) continue;
      for (int p = 0; p < P; p++) begin
        offered[p] += longint'(s_tvalid[p]);
        taken[p] += longint'(s_tvalid[p] && s_tready[p]);
        if (m_tvalid[p] && m_tready[p]) bytes_out[p] += longint'($countones(m_tkeep[p]));
        not_ready += longint'(!m_tready[p]);
      end
    end

    // rates
    slowest = gbps(bytes_out[0], window);
    in_slowest = real'(taken[0]) / real'(window);
    for (int p = 0; p < P; p++) begin
      real rate = gbps(bytes_out[p], window);
      real beats = real'(taken[p]) / real'(window);
      mean += rate / real'(P);
      in_mean += beats / real'(P);
      if (rate < slowest) begin
        slowest = rate;
        slowest_port = p;
      end
      if (beats < in_slowest) in_slowest = beats;
      result.check(offered[p] == longint'(window), $sformatf(
                   "port %0d had tvalid high in %0d of %0d cycles", p, offered[p], window));
      result.check(rate >= floor_gbps, $sformatf("port %0d delivered %.2f Gb/s, below %.1f", p, rate,
                                                 floor_gbps));
    end
    result.check(not_ready == 0, $sformatf("egress tready low in %0d port cycles", not_ready));
    $display("packets of %0d bytes, every port to the next, %0d cycles after a warm-up of %0d", length,
             window, RATE_WARMUP);
    $display("ingress beats taken per cycle: slowest %.4f, mean %.4f", in_slowest, in_mean);
    $display("packet bytes out at %.0f MHz: slowest %.2f Gb/s (port %0d), mean %.2f Gb/s",
             CLOCK_GHZ * 1000.0, slowest, slowest_port, mean);

    drain();
    finish(result);
  endtask

  // Line B runs LAG_SLOTS packet slots behind line A at 25G. Every DRAIN_PERIOD packets A loses one
  // packet that B carries, and half a period later a packet that neither line carries, so A's
  // packets wait behind the missing number until B catches up and then drain from the line
  // buffer while A keeps arriving at line rate.
  localparam int LINE_SLOT = 158;
  localparam int LAG_SLOTS = 8;
  localparam int DRAIN_PERIOD = 64;
  localparam int DRAIN_MESSAGES = 91;

  bit drain_poll_stop;
  bit drain_poll_done;
  int drain_waits_seen;
  int drain_peak_held;
  int drain_last_started = -1;
  int drain_index[int];

  // a packet and its idle cycles fill exactly one slot, so the lag stays fixed
  task automatic slot_send(int line, packet p);
    drive_t entries[$];
    schedule(entries, p, (line == 0) ? PORT_A : PORT_B, 0);
    if (entries.size() > LINE_SLOT) fail($sformatf("packet of %0d cycles in a slot of %0d", entries.size(), LINE_SLOT));
    foreach (entries[i]) begin
      if (line == 0) drive_a.push_back(entries[i]);
      else drive_b.push_back(entries[i]);
    end
    line_idle(line, LINE_SLOT - entries.size());
  endtask

  // the byte times of frames whose messages have all been checked
  task automatic forget_frame(int frame_id, int length);
    for (int b = 0; b < length; b++) byte_cycle.delete((longint'(frame_id) << 16) | longint'(b));
    good_verdict_cycle.delete(frame_id);
  endtask

  // STATUS.WAITING_A rises once per wait
  task automatic poll_waiting();
    logic [31:0] status;
    bit was_waiting = 0;
    while (!drain_poll_stop) begin
      csr_read(venue_addr(8'(VENUE), FEED_STATUS), status);
      if (status[FEED_STATUS_WAITING_A_LSB] && !was_waiting) drain_waits_seen++;
      was_waiting = status[FEED_STATUS_WAITING_A_LSB];
    end
    drain_poll_done = 1;
  endtask

  always @(posedge clk) begin
    if (!rst && line_a.payload.valid && line_a.payload.first &&
        drain_index.exists(int'(line_a.payload.frame_id)))
      drain_last_started = drain_index[int'(line_a.payload.frame_id)];
  end

  // packets of line A that have started and are not yet shown whole
  function automatic void note_held(longint unsigned first_seq);
    int held;
    if (exp_msgs.size() == 0) return;
    held = drain_last_started - int'((exp_msgs[0].seq - first_seq) / DRAIN_MESSAGES) + 1;
    if (held > drain_peak_held) drain_peak_held = held;
  endfunction

  task automatic lag_drain(longint unsigned first_seq);
    longint unsigned seq = first_seq;
    int sent_ids[$];
    int sent_index[$];
    int sent_length[$];
    int events = 0;
    int gaps = 0;
    int frames = 0;
    bit after_loss = 0;
    longint start_cycle;

    // fields inside the 16 bytes of every message
    random_templates(1, 16);
    write_tables();
    commit_tables();

    drain_poll_stop = 0;
    drain_poll_done = 0;
    fork
      poll_waiting();
    join_none

    start_cycle = cycle;
    line_idle(1, LAG_SLOTS * LINE_SLOT);
    for (int i = 0; i < packets; i++) begin
      packet p = make_packet(seq, DRAIN_MESSAGES);
      packet q = copy_packet(p);
      int phase = i % DRAIN_PERIOD;
      bit lost_a = phase == DRAIN_PERIOD / 4;
      bit lost_both = phase == 3 * DRAIN_PERIOD / 4;
      int oldest;

      if (lost_a || lost_both) events++;
      if (lost_both) gaps++;
      drain_index[p.frame_id] = i;
      if (!lost_a && !lost_both) slot_send(0, p);
      else line_idle(0, LINE_SLOT);
      if (!lost_both) slot_send(1, q);
      else line_idle(1, LINE_SLOT);
      frames += int'(!lost_a && !lost_both) + int'(!lost_both);

      // the model in sequence order, where the packet after a loss may come from either line
      if (lost_a) begin
        expect_packet(1, q);
      end else if (!lost_both) begin
        int first_new = exp_msgs.size();
        expect_packet(0, p);
        if (after_loss)
          for (int m = first_new; m < exp_msgs.size(); m++) begin
            exp_msgs[m].other_frame_id = q.frame_id;
            exp_msgs[m].other_rx_ts = q.rx_ts;
          end
        bump("duplicates");
      end
      after_loss = lost_a || lost_both;
      seq += DRAIN_MESSAGES;

      sent_ids.push_back(p.frame_id);
      sent_ids.push_back(q.frame_id);
      sent_index.push_back(i);
      sent_index.push_back(i);
      sent_length.push_back(p.data.size());
      sent_length.push_back(q.data.size());
      oldest = (exp_msgs.size() > 0) ? int'((exp_msgs[0].seq - first_seq) / DRAIN_MESSAGES) : i;
      while (sent_index.size() > 0 && sent_index[0] < oldest - 2 * LAG_SLOTS - 4) begin
        int id = sent_ids.pop_front();
        forget_frame(id, sent_length.pop_front());
        drain_index.delete(id);
        void'(sent_index.pop_front());
      end
      while (drive_a.size() > 2 * LINE_SLOT) begin
        @(negedge clk);
        note_held(first_seq);
      end
    end

    wait_drained(200);
    drain_poll_stop = 1;
    wait (drain_poll_done);
    model_count["frames"] = frames;
    $display("lag drain: %0d packets, %0d frames, %0d messages, %0d losses, %0d gaps, %0d waits seen, at most %0d packets held on line A, %0d cycles",
             packets, frames, model_count["messages"], events, gaps, drain_waits_seen,
             drain_peak_held, cycle - start_cycle);
    if (drain_waits_seen != events)
      fail($sformatf("line A waited %0d times, the losses make it wait %0d times", drain_waits_seen, events));
    if ((model_count.exists("gaps") ? model_count["gaps"] : 0) != gaps)
      fail($sformatf("the model declares %0d gaps, the pattern holds %0d", model_count["gaps"], gaps));
  endtask

  // one-beat packets whose own verdict comes with their beat or a cycle before it

  // settle events to put on the next one-beat packet of each line
  dzh_settle_t settle_on_beat[2] = '{default: '0};

  // record paths on line A that a case must take, by frame id
  typedef enum {
    PATH_THROUGH,
    PATH_RAM_READ,
    PATH_SLOT,
    PATH_NO_SLOT
  } path_e;

  int path_frame[$];
  path_e path_kind[$];
  bit path_through_seen[int];
  bit path_read_seen[int];
  bit path_slot_seen[int];
  bit owed_check;

  always @(posedge clk) begin
    if (!rst && u_dut.u_line_a.record_through)
      path_through_seen[int'(u_dut.u_line_a.record_ram_wdata.packet.frame_id)] = 1;
    if (!rst && u_dut.u_line_a.record_inflight)
      path_read_seen[int'(u_dut.u_line_a.record_ram_rdata.packet.frame_id)] = 1;
    if (!rst && u_dut.u_line_a.slot_take)
      path_slot_seen[int'(u_dut.u_line_a.record_ram_wdata.packet.frame_id)] = 1;
  end

  function automatic void need_path(packet p, path_e kind);
    path_frame.push_back(p.frame_id);
    path_kind.push_back(kind);
  endfunction

  function automatic void check_paths();
    foreach (path_frame[i]) begin
      int id;
      bit seen;
      id = path_frame[i];
      case (path_kind[i])
        PATH_THROUGH: seen = path_through_seen.exists(id);
        PATH_RAM_READ: seen = path_read_seen.exists(id);
        PATH_SLOT: seen = path_slot_seen.exists(id);
        default: seen = !path_slot_seen.exists(id);
      endcase
      if (!seen)
        fail($sformatf("record of frame %0d did not take path %s", id, path_kind[i].name()));
    end
  endfunction

  function automatic packet one_beat_packet(longint unsigned seq);
    return sized_packet(seq, 1, 4);
  endfunction

  function automatic dzh_verdict_t frame_verdict(packet p, int port);
    dzh_verdict_t v;
    v = '0;
    v.valid = 1;
    v.good = p.good || p.settle_fate != 0;
    v.waiting = p.settle_fate != 0;
    v.reason = v.good ? VERDICT_GOOD : VERDICT_FCS;
    v.port = PORT_W'(port);
    v.frame_id = FRAME_ID_W'(p.frame_id);
    return v;
  endfunction

  function automatic dzh_settle_t frame_settle(int line, packet p, bit cancel);
    dzh_settle_t s;
    s = '0;
    s.valid = 1;
    s.cancel = cancel;
    s.port = PORT_W'((line == 0) ? PORT_A : PORT_B);
    s.first_id = FRAME_ID_W'(p.frame_id);
    s.last_id = FRAME_ID_W'(p.frame_id);
    return s;
  endfunction

  // The verdict comes on the beat itself when verdict_after is 0, and a cycle before it when
  // verdict_after is -1, as for a payload that starts in the closing beat of its frame.
  task automatic one_beat_send(int line, packet p, int verdict_after);
    drive_t e;
    drive_t entries[$];
    int port;
    port = (line == 0) ? PORT_A : PORT_B;
    if (p.data.size() > LANES) fail($sformatf("payload of %0d bytes in one beat", p.data.size()));
    e = idle_entry();
    e.ts_set = 1;
    e.ts_value = p.rx_ts;
    entries.push_back(e);
    e = idle_entry();
    e.payload.valid = 1;
    e.payload.first = 1;
    e.payload.last = 1;
    e.payload.port = PORT_W'(port);
    e.payload.frame_id = FRAME_ID_W'(p.frame_id);
    foreach (p.data[i]) begin
      e.payload.keep[i] = 1;
      e.payload.data[i] = p.data[i];
    end
    e.settle = settle_on_beat[line];
    settle_on_beat[line] = '0;
    entries.push_back(e);
    if (verdict_after < 0) begin
      entries[0].verdict = frame_verdict(p, port);
    end else begin
      repeat (verdict_after) entries.push_back(idle_entry());
      entries[$].verdict = frame_verdict(p, port);
    end
    repeat (2) entries.push_back(idle_entry());
    foreach (entries[i]) begin
      if (line == 0) drive_a.push_back(entries[i]);
      else drive_b.push_back(entries[i]);
    end
  endtask

  task automatic settle_send(int line, dzh_settle_t s);
    drive_t e;
    e = idle_entry();
    e.settle = s;
    if (line == 0) drive_a.push_back(e);
    else drive_b.push_back(e);
  endtask

  // good, waiting then settled good, and waiting then cancelled
  function automatic packet fated(longint unsigned seq, int fate);
    packet p;
    p = one_beat_packet(seq);
    p.settle_fate = fate;
    p.good = fate != 2;
    return p;
  endfunction

  // a header that counts one message and carries none, the only packet with a header that fits
  // in a closing beat with the FCS
  function automatic packet header_only(longint unsigned seq, int fate);
    packet p;
    p = new_packet(seq, 1);
    p.settle_fate = fate;
    p.good = fate != 2;
    return p;
  endfunction

  function automatic void one_beat_expect(packet p, int verdict_after, int vstate);
    p.vstate = vstate;
    step(STEP_ONE_BEAT, 0, p, verdict_after);
    step(STEP_EXPECT, 0, p);
  endfunction

  // line B decodes a packet last, so that a packet on line A is accepted a cycle after its beat
  function automatic void serve_line_b(ref longint unsigned seq);
    send_expect(1, sized_packet(seq, 3, 8));
    step(STEP_DRAIN, 0, null, 40);
    seq += 3;
  endfunction

  function automatic void first_beat_case(string case_name, longint unsigned first_seq);
    longint unsigned seq;
    packet w;
    packet f[$];
    seq = first_seq;
    owed_check = 1;
    case (case_name)
      "first_verdict_bad": begin
        // bad a cycle late after line B, then bad and good at once
        serve_line_b(seq);
        for (int i = 0; i < 3; i++) f.push_back(one_beat_packet(seq + i));
        f[0].good = 0;
        f[1].good = 0;
        one_beat_expect(f[0], 0, VSTATE_PENDING);
        step(STEP_DRAIN, 0, null, 40);
        one_beat_expect(f[1], 0, VSTATE_PENDING);
        step(STEP_DRAIN, 0, null, 40);
        one_beat_expect(f[2], 0, VSTATE_GOOD);
        step(STEP_DRAIN, 0, null, 40);
        seq += 3;

        // behind a head that waits out the hold, the second record goes through to the record
        // queue and the fourth is read back from the record RAM
        w = sized_packet(seq + 2, 3, 8);
        send_expect(0, w);
        seq += 5;
        for (int i = 0; i < 5; i++) f.push_back(one_beat_packet(seq + i));
        f[3].good = 0;
        f[5].good = 0;
        one_beat_expect(f[3], 0, VSTATE_PENDING);
        one_beat_expect(f[4], 2, VSTATE_GOOD);
        one_beat_expect(f[5], 0, VSTATE_PENDING);
        one_beat_expect(f[6], 2, VSTATE_GOOD);
        one_beat_expect(f[7], 2, VSTATE_GOOD);
        need_path(f[3], PATH_THROUGH);
        need_path(f[5], PATH_RAM_READ);
      end

      "first_verdict_hold": begin
        // above the expected number at the head of an empty line
        f.push_back(one_beat_packet(seq + 2));
        one_beat_expect(f[0], 0, VSTATE_GOOD);
        step(STEP_DRAIN, 0, null, hold_cycles + 100);
        seq += 3;

        // each one-beat packet waits again once the waiting head has gone
        w = sized_packet(seq + 2, 3, 8);
        send_expect(0, w);
        seq += 5;
        f.push_back(one_beat_packet(seq + 1));
        f.push_back(one_beat_packet(seq + 2));
        f.push_back(one_beat_packet(seq + 4));
        f.push_back(one_beat_packet(seq + 5));
        f.push_back(one_beat_packet(seq + 6));
        one_beat_expect(f[1], 0, VSTATE_GOOD);
        one_beat_expect(f[2], 2, VSTATE_GOOD);
        one_beat_expect(f[3], 0, VSTATE_GOOD);
        one_beat_expect(f[4], 2, VSTATE_GOOD);
        one_beat_expect(f[5], 2, VSTATE_GOOD);
        need_path(f[1], PATH_THROUGH);
        need_path(f[3], PATH_RAM_READ);
      end

      "first_settle": begin
        // waiting above the expected number, settled good, then cancelled with a packet behind
        f.push_back(fated(seq + 2, 1));
        one_beat_expect(f[0], 0, VSTATE_GOOD);
        step(STEP_IDLE, 0, null, 20);
        step(STEP_SETTLE, 0, f[0], 0);
        step(STEP_DRAIN, 0, null, hold_cycles + 100);
        seq += 3;
        f.push_back(fated(seq + 2, 2));
        f.push_back(one_beat_packet(seq));
        one_beat_expect(f[1], 0, VSTATE_PENDING);
        one_beat_expect(f[2], 2, VSTATE_GOOD);
        step(STEP_IDLE, 0, null, 20);
        step(STEP_SETTLE, 0, f[1], 1);
        step(STEP_DRAIN, 0, null, 40);
        seq += 1;

        // accepted a cycle late while waiting, then cancelled and settled good
        serve_line_b(seq);
        f.push_back(fated(seq, 2));
        one_beat_expect(f[3], 0, VSTATE_PENDING);
        step(STEP_IDLE, 0, null, 30);
        step(STEP_SETTLE, 0, f[3], 1);
        step(STEP_DRAIN, 0, null, 40);
        seq += 1;
        serve_line_b(seq);
        f.push_back(fated(seq, 1));
        one_beat_expect(f[4], 0, VSTATE_PENDING);
        step(STEP_IDLE, 0, null, 30);
        step(STEP_SETTLE, 0, f[4], 0);
        step(STEP_DRAIN, 0, null, 40);
        seq += 1;

        // Behind a waiting head, records settled in the record queue, in the record RAM in
        // back-to-back cycles while the slot settled the cycle before drains, and in the cycle
        // they are written to the RAM.
        w = sized_packet(seq + 2, 3, 8);
        send_expect(0, w);
        seq += 5;
        f.push_back(fated(seq, 1));
        f.push_back(fated(seq + 1, 2));
        f.push_back(fated(seq + 2, 1));
        f.push_back(fated(seq + 3, 2));
        f.push_back(fated(seq + 4, 2));
        f.push_back(fated(seq + 5, 1));
        f.push_back(one_beat_packet(seq + 6));
        one_beat_expect(f[5], 0, VSTATE_GOOD);
        one_beat_expect(f[6], 0, VSTATE_PENDING);
        one_beat_expect(f[7], 2, VSTATE_GOOD);
        one_beat_expect(f[8], 2, VSTATE_PENDING);
        one_beat_expect(f[9], 2, VSTATE_PENDING);
        step(STEP_SETTLE_ON_BEAT, 0, f[9], 1);
        one_beat_expect(f[10], 2, VSTATE_GOOD);
        step(STEP_SETTLE_ON_BEAT, 0, f[10], 0);
        one_beat_expect(f[11], 2, VSTATE_GOOD);
        step(STEP_SETTLE, 0, f[6], 1);
        step(STEP_SETTLE, 0, f[7], 0);
        step(STEP_SETTLE, 0, f[8], 1);
        step(STEP_SETTLE, 0, f[5], 0);
        need_path(f[5], PATH_THROUGH);
        need_path(f[5], PATH_SLOT);
        for (int i = 6; i <= 8; i++) begin
          need_path(f[i], PATH_SLOT);
          need_path(f[i], PATH_RAM_READ);
        end
        for (int i = 9; i <= 10; i++) begin
          need_path(f[i], PATH_NO_SLOT);
          need_path(f[i], PATH_RAM_READ);
        end
      end

      "first_verdict_early": begin
        // above the expected number at the head of an empty line, good, and bad with a packet
        // behind that comes after the drop and is accepted before its verdict
        f.push_back(header_only(seq + 2, 0));
        one_beat_expect(f[0], -1, -1);
        step(STEP_DRAIN, 0, null, hold_cycles + 100);
        seq += 3;
        f.push_back(header_only(seq + 2, 0));
        f[1].good = 0;
        f.push_back(one_beat_packet(seq));
        one_beat_expect(f[1], -1, -1);
        one_beat_expect(f[2], 2, VSTATE_PENDING);
        step(STEP_DRAIN, 0, null, 40);
        seq += 1;

        // waiting, settled on the beat good and cancelled, and settled good later
        f.push_back(header_only(seq + 2, 1));
        step(STEP_SETTLE_ON_BEAT, 0, f[3], 0);
        one_beat_expect(f[3], -1, -1);
        step(STEP_DRAIN, 0, null, hold_cycles + 100);
        seq += 3;
        f.push_back(header_only(seq + 2, 2));
        f.push_back(one_beat_packet(seq));
        step(STEP_SETTLE_ON_BEAT, 0, f[4], 1);
        one_beat_expect(f[4], -1, -1);
        one_beat_expect(f[5], 2, VSTATE_PENDING);
        step(STEP_DRAIN, 0, null, 40);
        seq += 1;
        f.push_back(header_only(seq + 2, 1));
        one_beat_expect(f[6], -1, -1);
        step(STEP_IDLE, 0, null, 20);
        step(STEP_SETTLE, 0, f[6], 0);
        step(STEP_DRAIN, 0, null, hold_cycles + 100);
        seq += 3;

        // packets with a message, bad a cycle late after line B and good at once
        serve_line_b(seq);
        f.push_back(one_beat_packet(seq));
        f[7].good = 0;
        f.push_back(one_beat_packet(seq + 1));
        one_beat_expect(f[7], -1, VSTATE_PENDING);
        step(STEP_DRAIN, 0, null, 40);
        one_beat_expect(f[8], -1, VSTATE_GOOD);
        step(STEP_DRAIN, 0, null, 40);
        seq += 2;

        // behind a waiting head, through the record queue and from the record RAM
        w = sized_packet(seq + 2, 3, 8);
        send_expect(0, w);
        seq += 5;
        f.push_back(one_beat_packet(seq));
        f[9].good = 0;
        f.push_back(one_beat_packet(seq + 1));
        f.push_back(header_only(seq + 3, 0));
        f.push_back(one_beat_packet(seq + 4));
        f.push_back(one_beat_packet(seq + 5));
        one_beat_expect(f[9], -1, VSTATE_PENDING);
        one_beat_expect(f[10], 2, VSTATE_GOOD);
        one_beat_expect(f[11], -1, -1);
        one_beat_expect(f[12], 2, VSTATE_GOOD);
        one_beat_expect(f[13], 2, VSTATE_GOOD);
        need_path(f[9], PATH_THROUGH);
        need_path(f[11], PATH_RAM_READ);
      end

      default: fail($sformatf("unknown case '%s'", case_name));
    endcase
  endfunction

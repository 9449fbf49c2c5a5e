// Forward progress of the cache lanes and the transmit loop

  // Hold inputs of side a's requester completion unit from the bench. The
  // force acts on the unit's own admission terms, not on the port nets,
  // which the sending unit shares, so both sides see a plain stall. It
  // changes at the falling edge, so that no flop samples it in the middle
  // of an update.
  task automatic progress_hold_appends(input bit hold);
    @(negedge clk);
    if (hold) force u_a.u_dut.u_req_comp.room_ap_reg = 1'b0;
    else release u_a.u_dut.u_req_comp.room_ap_reg;
  endtask

  task automatic progress_hold_items(input bit hold);
    @(negedge clk);
    if (hold) force u_a.u_dut.u_req_comp.new_item_open = 1'b0;
    else release u_a.u_dut.u_req_comp.new_item_open;
  endtask

  task automatic progress_hold_tx_items(input bit hold);
    @(negedge clk);
    if (hold) force u_a.u_dut.u_req_tx.u_items.take_item = 1'b0;
    else release u_a.u_dut.u_req_tx.u_items.take_item;
  endtask

  // Items that side a's requester transmit unit takes, by kind
  int unsigned progress_credits;
  int unsigned progress_rewinds;
  int unsigned progress_grants;
  int unsigned progress_full_cycles;

  // GRANTs that side a's cache sends back, refusals of the completion unit's
  // feedback, and the most slots with feedback pending in that unit
  int unsigned progress_grant_backs;
  int unsigned progress_comp_refusals;
  int unsigned progress_comp_pending_max;

  // Print the state of the completion feedback loop on side a at a hang
  initial begin : progress_hang_report
    string phases;
    @(hang_detected);
    phases = "";
    for (int e = 0; e < 32; e++)
      phases = {phases, $sformatf(" %0d:%0d", u_a.u_dut.u_qpc.u_lanes.u_wait.valid_reg[e],
                                  u_a.u_dut.u_qpc.u_lanes.u_wait.phase_reg[e])};
    note($sformatf("side a at the hang: event queue %0d, slots with feedback %0d, item room %0d, completion owner queue valid %0d",
                   u_a.u_dut.u_req_comp.ev_count, u_a.u_dut.u_req_comp.feedback_count,
                   u_a.u_dut.u_req_comp.room_out_reg, u_a.u_dut.u_req_comp.s_comp_valid));
    note($sformatf("side a cache: sources blocked %b, owner wait %b, free wait entries %0d, GRANT back valid %0d",
                   u_a.u_dut.u_qpc.u_lanes.u_local.unused_blocked,
                   u_a.u_dut.u_qpc.u_lanes.u_local.owner_wait_reg,
                   u_a.u_dut.u_qpc.u_lanes.u_wait.free_count_reg, u_a.u_dut.u_qpc.m_back_valid));
    note($sformatf("side a wait entries (valid:phase):%s", phases));
    phases = "";
    for (int w = 0; w < 8; w++)
      phases = {phases, $sformatf(" %0d", u_a.u_dut.u_qpc.u_pins.count_reg[(qpn_of(0, 0) % 128) * 8 + w])};
    note($sformatf("side a pins of the set's ways:%s, park places free %0d and %0d, sessions taken %b",
                   phases, u_a.u_dut.u_qpc.u_lanes.u_park.unused_free_count[7:0],
                   u_a.u_dut.u_qpc.u_lanes.u_park.unused_free_count[15:8],
                   u_a.u_dut.u_req_tx.u_items.sess_valid_reg));
    note($sformatf("side a S3: local valid %0d current %0d replay %0d source %0d kind %0d done %0d, network valid %0d done %0d",
                   u_a.u_dut.u_qpc.u_lanes.local_s3_valid, u_a.u_dut.u_qpc.u_lanes.local_s3_current,
                   u_a.u_dut.u_qpc.u_lanes.local_s3_replay, u_a.u_dut.u_qpc.u_lanes.local_s3_src,
                   u_a.u_dut.u_qpc.u_lanes.local_s3_item[`BSR_CI_KIND], u_a.u_dut.u_qpc.u_lanes.local_done,
                   u_a.u_dut.u_qpc.u_lanes.net_s3_valid, u_a.u_dut.u_qpc.u_lanes.net_done));
    for (int g = 0; g < 7; g++)
      if (u_a.u_dut.u_qpc.u_lanes.u_local.unused_blocked[g]) begin
        note($sformatf("side a source %0d blocked on kind %0d, refused at cycle %0d with %0d entries free, park room %0d, entry match %0d, last wake-up at cycle %0d",
                       g, u_a.u_dut.u_qpc.u_lanes.u_local.issue_data[g*`BSR_LI_W+:4], progress_refused_at[g],
                       progress_refused_free[g], progress_refused_room[g], progress_refused_match[g],
                       progress_woken_at));
        note($sformatf("side a source %0d refusal terms: %s", g, progress_refused_why[g]));
      end
  end

  // last refusal of each cache source and the last wake-up after it
  longint progress_refused_at[7];
  longint progress_woken_at;
  int unsigned progress_refused_free[7];
  bit progress_refused_room[7];
  bit progress_refused_match[7];
  string progress_refused_why[7];

  always @(posedge clk) begin : progress_refusal_monitor
    for (int g = 0; g < 7; g++) begin
      if (u_a.u_dut.u_qpc.u_lanes.local_refuse[g]) begin
        progress_refused_at[g] = cycle;
        progress_refused_free[g] = u_a.u_dut.u_qpc.u_lanes.u_wait.free_count_reg;
        progress_refused_room[g] = u_a.u_dut.u_qpc.u_lanes.local_room;
        progress_refused_match[g] = |u_a.u_dut.u_qpc.u_lanes.u_wait.local_match;
        progress_refused_why[g] = $sformatf("hit %0d target %0d joins %0d need %0d free %0d room %0d cmd %0d",
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.local_hit_any,
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.local_target_any,
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.local_joins_net,
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.local_need,
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.free_count,
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.local_room,
            u_a.u_dut.u_qpc.u_lanes.u_wait.u_decide.local_is_cmd);
      end
    end
    if (u_a.u_dut.u_qpc.u_lanes.unblock) progress_woken_at = cycle;
  end

  always @(posedge clk) begin : progress_cache_monitor
    if (u_a.u_dut.u_qpc.m_back_valid && u_a.u_dut.u_qpc.m_back_ready) progress_grant_backs++;
    if (u_a.u_dut.u_qpc.u_lanes.local_refuse[2]) progress_comp_refusals++;
    if (u_a.u_dut.u_req_comp.feedback_count > progress_comp_pending_max)
      progress_comp_pending_max = u_a.u_dut.u_req_comp.feedback_count;
  end

  always @(posedge clk) begin : progress_monitor
    if (u_a.u_dut.u_req_tx.s_txreq_valid && u_a.u_dut.u_req_tx.s_txreq_ready) begin
      case (u_a.u_dut.u_req_tx.s_txreq_data[`BSR_CI_KIND])
        `BSR_LK_CREDIT: progress_credits++;
        `BSR_LK_REWIND: progress_rewinds++;
        `BSR_LK_GRANT: progress_grants++;
        default: ;
      endcase
    end
    if (&u_a.u_dut.u_req_tx.u_items.sess_valid_reg) progress_full_cycles++;
  end

  // Every transmit session waits to append while credits and rewinds queue
  task automatic test_progress_tx_loop();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned base;
    int unsigned credits_before;
    int unsigned rewinds_before;
    int unsigned full_before;
    int unsigned hold_cycles = 6000;

    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    t = traffic_default();
    t.nqp = 24;
    t.msgs = 1;
    t.min_len = 1500;
    t.max_len = 2000;
    t.ops = 4'b0100;
    t.both_dirs = 0;
    ack_timeout_code = 2;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    note($sformatf("%0d QPs on side a, one two-packet Write each", t.nqp));

    // First round, with four first packets lost so that NAKs and rewinds follow
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    base = u_link.a2b.frames_in;
    for (int k = 0; k < 4; k++) u_link.a2b.drop_frame(base + 6 * k);
    post_all(0);
    while (u_link.a2b.frames_in < base + 12) @(posedge clk);
    note("first round on the wire");

    // Second round while the appends are held: the sessions fill and wait
    progress_hold_appends(1);
    credits_before = progress_credits;
    rewinds_before = progress_rewinds;
    full_before = progress_full_cycles;
    send_list[0].delete();
    recv_list[1].delete();
    t.msgs = 2;
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    post_all(0);
    note($sformatf("appends held for %0d cycles, second round posted", hold_cycles));
    repeat (hold_cycles) @(posedge clk);
    note($sformatf("while held: all sessions taken for %0d cycles, %0d CREDIT and %0d REWIND items taken",
                   progress_full_cycles - full_before, progress_credits - credits_before,
                   progress_rewinds - rewinds_before));
    if (progress_full_cycles == full_before) fail("the transmit sessions were never all taken");
    if (progress_credits == credits_before) fail("no CREDIT taken while the appends were held");
    progress_hold_appends(0);

    drain(4000);
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    note($sformatf("REWIND items taken in the run: %0d", progress_rewinds));
    if (stat[0][`BSR_STAT_QP_ERR] + stat[1][`BSR_STAT_QP_ERR] != 0) fail("a QP went to ERR");
  endtask

  // Timer expiries, rewinds and replayed responses of many QPs in one cache
  // set while the completion unit takes no item
  task automatic test_progress_comp_events();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned base;
    int unsigned hold_cycles = 3000;
    int unsigned cold = 32;

    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("cold_qps=%d", cold));
    t = traffic_default();
    t.nqp = cold + 1;
    t.msgs = 1;
    t.min_len = 200;
    t.max_len = 2000;
    t.ops = 4'b0101;
    t.both_dirs = 0;
    qpn_stride = 128;
    ack_timeout_code = 1;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    note($sformatf("%0d QPs per side at a stride of 128, so that they share one cache set", t.nqp));

    // Lose one frame in four, so that many ACK timers fall due together
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    base = u_link.a2b.frames_in;
    for (int k = 0; k < 16; k++) u_link.a2b.drop_frame(base + 4 * k + 1);
    post_all(0);
    while (u_link.a2b.frames_in < base + 40) @(posedge clk);

    // Fill the completion unit's queue in the cache while the timers fire
    for (int round = 0; round < 3; round++) begin
      progress_hold_items(1);
      repeat (hold_cycles) @(posedge clk);
      progress_hold_items(0);
      note($sformatf("round %0d: completion items held for %0d cycles", round, hold_cycles));
      repeat (hold_cycles) @(posedge clk);
      poll_side(0);
      poll_side(1);
    end

    drain(4000);
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    if (stat[0][`BSR_STAT_TIMEOUT] == 0) fail("side a timed out no request");
    if (stat[0][`BSR_STAT_CTX_EVICT] == 0) fail("side a evicted no context");
    if (stat[0][`BSR_STAT_QP_ERR] + stat[1][`BSR_STAT_QP_ERR] != 0) fail("a QP went to ERR");
  endtask

  // More QPs in one cache set than wait entries, with the transmit unit's
  // items held so that the sessions and queued items keep every way pinned
  task automatic test_progress_grant_back();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned hold_cycles = 3000;
    int unsigned backs_before;

    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    t = traffic_default();
    t.nqp = 48;
    t.msgs = 3;
    t.min_len = 500;
    t.max_len = 4000;
    t.ops = 4'b0001;
    t.both_dirs = 0;
    qpn_stride = 128;
    ack_timeout_code = 2;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    note($sformatf("%0d QPs per side at a stride of 128, so that they share one cache set", t.nqp));

    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    post_all(0);

    // Hold the transmit unit's items in rounds while GRANTs miss
    for (int round = 0; round < 3; round++) begin
      backs_before = progress_grant_backs;
      progress_hold_tx_items(1);
      repeat (hold_cycles) @(posedge clk);
      progress_hold_tx_items(0);
      note($sformatf("round %0d: transmit items held for %0d cycles, %0d GRANTs sent back", round,
                     hold_cycles, progress_grant_backs - backs_before));
      repeat (hold_cycles) @(posedge clk);
      poll_side(0);
      poll_side(1);
    end

    drain(4000);
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    note($sformatf("GRANTs sent back on side a: %0d", progress_grant_backs));
    if (progress_grant_backs == 0) fail("side a sent no GRANT back");
    if (stat[0][`BSR_STAT_CTX_EVICT] == 0) fail("side a evicted no context");
    if (stat[0][`BSR_STAT_QP_ERR] + stat[1][`BSR_STAT_QP_ERR] != 0) fail("a QP went to ERR");
  endtask

  // Completion feedback while the cache refuses misses for want of wait
  // entries, with many QPs of one set timing out and their responses held
  task automatic test_progress_comp_refused();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned base;
    int unsigned hold_cycles = 3000;
    int unsigned cold = 48;

    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("cold_qps=%d", cold));
    watchdog_limit = 40000;
    t = traffic_default();
    t.nqp = cold;
    t.msgs = 2;
    t.min_len = 200;
    t.max_len = 3000;
    t.ops = 4'b0101;
    t.both_dirs = 0;
    qpn_stride = 128;
    ack_timeout_code = 1;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    note($sformatf("%0d QPs per side at a stride of 128, so that they share one cache set", t.nqp));

    // Lose one frame in three, so that many ACK timers fall due together
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    base = u_link.a2b.frames_in;
    for (int k = 0; k < 24; k++) u_link.a2b.drop_frame(base + 3 * k + 1);
    post_all(0);
    while (u_link.a2b.frames_in < base + 40) @(posedge clk);

    // Hold the completion unit's items and the transmit unit's items
    for (int round = 0; round < 4; round++) begin
      progress_hold_items(1);
      progress_hold_tx_items(1);
      repeat (hold_cycles) @(posedge clk);
      progress_hold_tx_items(0);
      repeat (hold_cycles / 2) @(posedge clk);
      progress_hold_items(0);
      note($sformatf("round %0d: %0d refusals of completion feedback, at most %0d slots with feedback pending",
                     round, progress_comp_refusals, progress_comp_pending_max));
      repeat (hold_cycles) @(posedge clk);
      poll_side(0);
      poll_side(1);
    end

    drain(4000);
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    note($sformatf("completion feedback refused %0d times, at most %0d slots with feedback pending",
                   progress_comp_refusals, progress_comp_pending_max));
    if (stat[0][`BSR_STAT_WAIT_REFUSED] == 0) fail("side a refused no item for want of a wait entry");
    if (stat[0][`BSR_STAT_CTX_EVICT] == 0) fail("side a evicted no context");
    if (stat[0][`BSR_STAT_TIMEOUT] == 0) fail("side a timed out no request");
    if (stat[0][`BSR_STAT_QP_ERR] + stat[1][`BSR_STAT_QP_ERR] != 0) fail("a QP went to ERR");
  endtask

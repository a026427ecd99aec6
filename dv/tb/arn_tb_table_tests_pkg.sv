// =============================================================================
// arn_tb_table_tests_pkg.sv : FDB learning and table window tests
// =============================================================================

package arn_tb_table_tests_pkg;
  import arn_pkg::*;
  import arn_ref_frame_pkg::*;
  import arn_ref_model_pkg::*;
  import arn_tb_bfm_pkg::*;
  import arn_tb_env_pkg::*;
  import arn_tb_tests_pkg::*;
  import arn_tb_stream_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [23:0] FWD_SID_INDEX          = FWD_BASE + 24'h40C;
  localparam logic [23:0] FRER_RCVY_CONFIG_REG   = FRER_BASE + 24'h014;

  localparam int          FDB_BUCKET_BITS        = 11;
  localparam int          FDB_WAY_BIT            = 13;
  localparam int          SID_BUCKET_BITS        = $clog2(NUM_STREAMS / 4);
  localparam int          SID_WAY_BIT            = 12;
  localparam int          SID_STASH              = 8;
  localparam int          BUCKET_SLOTS           = 4;

  localparam logic [31:0] STATUS_BUSY            = 32'h1;
  localparam logic [31:0] STATUS_DONE            = 32'h2;
  localparam logic [31:0] STATUS_FOUND           = 32'h4;
  localparam logic [31:0] STATUS_FULL            = 32'h8;

  localparam logic [31:0] ENTRY_STATIC           = 32'h100;
  localparam logic [31:0] ENTRY_AGE              = 32'h200;
  localparam logic [31:0] ENTRY_VALID            = 32'h400;

  // ---------------------------------------------------------------------------
  // Table hash
  // ---------------------------------------------------------------------------
  // CRC-32 remainder of a 60-bit {VID, MAC} key, most significant bit first,
  // zero initial remainder and no final inversion (Forwarding, section 6.1)
  function automatic logic [31:0] table_hash(logic [59:0] key);
    logic [31:0] remainder;
    remainder = '0;
    for (int i = 59; i >= 0; i--) begin
      bit shifted;
      shifted   = remainder[31];
      remainder = remainder << 1;
      if (shifted != key[i]) remainder ^= 32'h04C1_1DB7;
    end
    return remainder;
  endfunction

  function automatic logic [59:0] table_key(int vid, logic [47:0] mac);
    return {12'(vid), mac};
  endfunction

  // ---------------------------------------------------------------------------
  // Expected table contents
  // ---------------------------------------------------------------------------
  // Two hash ways of four-slot buckets and an optional stash, filled by the
  // commands of the test only. A location is coded as in FDB_INDEX and
  // SID_INDEX, and -1 stands for none.
  class arn_table_shadow;
    int          bucket_bits;
    int          way_bit;
    int          stash_size;
    logic [59:0] slot_key[int];
    int          slot_value[int];
    logic [59:0] stash_key[int];
    int          stash_value[int];

    function new(int bucket_bits_in, int way_bit_in, int stash_size_in);
      bucket_bits = bucket_bits_in;
      way_bit     = way_bit_in;
      stash_size  = stash_size_in;
    endfunction

    function int bucket(int way, logic [59:0] key);
      logic [31:0] remainder;
      remainder = table_hash(key);
      if (way == 1) remainder = remainder >> 16;
      return int'(remainder) & ((1 << bucket_bits) - 1);
    endfunction

    function int location(int way, logic [59:0] key, int slot);
      return (way << way_bit) | (bucket(way, key) << 2) | slot;
    endfunction

    function int stash_location(int entry);
      return 32'h2000 | (((entry >> 2) & 1) << 2) | (entry & 3);
    endfunction

    function int used(int way, logic [59:0] key);
      int count;
      count = 0;
      for (int s = 0; s < BUCKET_SLOTS; s++) if (slot_key.exists(location(way, key, s))) count++;
      return count;
    endfunction

    // Search order: way 0, way 1, stash, lower slots first
    function int find(logic [59:0] key);
      for (int way = 0; way < 2; way++) begin
        for (int s = 0; s < BUCKET_SLOTS; s++) begin
          int here;
          here = location(way, key, s);
          if (slot_key.exists(here) && slot_key[here] == key) return here;
        end
      end
      for (int e = 0; e < stash_size; e++) begin
        if (stash_key.exists(e) && stash_key[e] == key) return stash_location(e);
      end
      return -1;
    endfunction

    function int value_at(int here);
      if (here[13] && stash_size > 0) return stash_value[{here[2], here[1:0]}];
      return slot_value[here];
    endfunction

    // Returns the location taken, -1 when refused, and whether the key existed
    function int insert(logic [59:0] key, int value, output bit found);
      int here;
      int way;
      here  = find(key);
      found = here >= 0;
      if (!found) begin
        way = used(1, key) < used(0, key) ? 1 : 0;
        for (int s = 0; s < BUCKET_SLOTS && here < 0; s++) begin
          if (!slot_key.exists(location(way, key, s))) here = location(way, key, s);
        end
        for (int e = 0; e < stash_size && here < 0; e++) begin
          if (!stash_key.exists(e)) here = stash_location(e);
        end
        if (here < 0) return -1;
      end
      if (here[13] && stash_size > 0) begin
        stash_key[{here[2], here[1:0]}]   = key;
        stash_value[{here[2], here[1:0]}] = value;
      end else begin
        slot_key[here]   = key;
        slot_value[here] = value;
      end
      return here;
    endfunction

    function int remove(logic [59:0] key);
      int here;
      here = find(key);
      if (here < 0) return -1;
      if (here[13] && stash_size > 0) begin
        stash_key.delete({here[2], here[1:0]});
        stash_value.delete({here[2], here[1:0]});
      end else begin
        slot_key.delete(here);
        slot_value.delete(here);
      end
      return here;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Base of the table tests
  // ---------------------------------------------------------------------------
  virtual class arn_tb_table_test extends arn_tb_traffic_test;
    localparam int POST_READS = 4;
    localparam int POLL_LIMIT = 300;

    arn_table_shadow fdb_table;
    arn_table_shadow sid_table;
    int              command_jitter;

    function new(arn_tb_env test_env, longint watchdog);
      super.new(test_env, watchdog);
      fdb_table = new(FDB_BUCKET_BITS, FDB_WAY_BIT, 0);
      sid_table = new(SID_BUCKET_BITS, SID_WAY_BIT, SID_STASH);
    endfunction

    // Random unicast address, locally administered
    function logic [47:0] random_mac();
      return {8'h02, 8'($urandom), 32'($urandom)};
    endfunction

    // Reads a command status until done. The reads follow the command write
    // at once, and every read must show BUSY or DONE, never both or neither,
    // and BUSY never after DONE.
    task finish_command(logic [23:0] address, string what, output logic [31:0] status);
      bit done_seen;
      done_seen = 0;
      for (int i = 0; i < POLL_LIMIT; i++) begin
        env.read(address, status, RESP_OKAY, 1);
        if (status[1:0] == 2'b00) begin
          env.error($sformatf("%s: read %0d after the command shows %08h, neither BUSY nor DONE",
                              what, i, status));
        end else if (status[1:0] == 2'b11) begin
          env.error($sformatf("%s: read %0d after the command shows %08h, BUSY and DONE", what,
                              i, status));
        end else if (status[0] && done_seen) begin
          env.error($sformatf("%s: read %0d after the command shows BUSY after DONE", what, i));
        end
        if (status[1:0] == 2'b10) done_seen = 1;
        if (done_seen && i >= POST_READS - 1) return;
      end
      env.error($sformatf("%s: not done after %0d reads", what, POLL_LIMIT));
    endtask

    // A random wait before a command write moves it against the aging visits
    task jitter();
      if (command_jitter > 0) env.wait_cycles($urandom_range(0, command_jitter - 1));
    endtask

    // Polls until done without judging the reads in between
    task wait_done(logic [23:0] address, string what, output logic [31:0] status);
      for (int i = 0; i < POLL_LIMIT; i++) begin
        env.read(address, status, RESP_OKAY, 1);
        if (status[1:0] == 2'b10) return;
      end
      env.error($sformatf("%s: not done after %0d reads", what, POLL_LIMIT));
    endtask

    task wait_idle(logic [23:0] address, output logic [31:0] status);
      for (int i = 0; i < POLL_LIMIT; i++) begin
        env.read(address, status, RESP_OKAY, 1);
        if (!status[0]) return;
      end
    endtask

    task compare(logic [23:0] address, logic [31:0] expected, logic [31:0] mask, string what);
      logic [31:0] value;
      env.read(address, value);
      check((value & mask) == (expected & mask),
            $sformatf("%s: register %06h reads %08h, expected %08h (mask %08h)", what, address,
                      value, expected, mask));
    endtask

    // -------------------------------------------------------------------------
    // FDB window
    // -------------------------------------------------------------------------
    task fdb_key(logic [59:0] key);
      env.write(FWD_FDB_MAC_LO, key[31:0]);
      env.write(FWD_FDB_MAC_HI, {4'h0, key[59:48], key[47:32]});
    endtask

    // Lookup with the status judged, then FOUND and the result registers
    // against the expected table
    task fdb_lookup(logic [59:0] key, bit judge, output bit found, output logic [31:0] entry);
      logic [31:0] status;
      logic [31:0] index;
      string       what;
      int          here;
      what = $sformatf("FDB lookup of %015h", key);
      fdb_key(key);
      env.write(FWD_FDB_INDEX, 32'h0);
      jitter();
      env.write(FWD_FDB_CMD, 3);
      if (judge) finish_command(FWD_FDB_CMD, what, status);
      else wait_done(FWD_FDB_CMD, what, status);
      found = status[2];
      env.read(FWD_FDB_ENTRY, entry);
      env.read(FWD_FDB_INDEX, index);
      here = fdb_table.find(key);
      if (here < 0) return;
      check(found, $sformatf("%s: FOUND clear at done (status %08h)", what, status));
      check(index[13:0] == 14'(here), $sformatf("%s: FDB_INDEX %04h at done, expected %04h", what,
                                              index[13:0], here));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // fdb_learn_race: learning while management commands and aging visits keep
  // the table engine busy
  // ---------------------------------------------------------------------------
  class arn_test_fdb_learn_race extends arn_tb_table_test;
    localparam int     STATIONS   = 40;
    localparam longint SPACING_PS = 250_000;
    localparam int     SETTLE     = 450;

    logic [59:0] unrelated_key = table_key(1, 48'h02_AA_00_00_00_01);
    bit          management_on;
    bit          management_running;
    int          commands;

    function new(arn_tb_env test_env);
      super.new(test_env, 200_000);
    endfunction

    function logic [47:0] new_station(int phase, int i);
      return station(i % NUM_PORTS, 1 + phase * 8 + i / NUM_PORTS);
    endfunction

    // Lookups of a key that is never in the table, each written as soon as
    // the one before is done
    task management_load();
      logic [31:0] status;
      management_running = 1;
      fdb_key(unrelated_key);
      while (management_on) begin
        env.write(FWD_FDB_CMD, 3);
        wait_done(FWD_FDB_CMD, "FDB lookup under learning", status);
        check(!status[2], "lookup of the unrelated key found it");
        commands++;
      end
      management_running = 0;
    endtask

    // One broadcast from each new station, then every station looked up
    task learn_phase(int phase, bit with_management);
      longint start_ps;
      int     missing;
      int     wrong;
      logic [31:0] overflow;
      logic [31:0] full;

      start_ps = $time + 1_000_000;
      for (int i = 0; i < STATIONS; i++) begin
        arn_frame item;
        item              = build_frame(48'hFFFF_FFFF_FFFF, new_station(phase, i), 64);
        item.ingress_port = i % NUM_PORTS;
        item.ready_ps     = start_ps + longint'(i) * SPACING_PS;
        env.send(item);
      end

      commands      = 0;
      management_on = with_management;
      if (with_management) begin
        fork
          management_load();
        join_none
      end
      while (!env.ingress_idle()) env.wait_cycles(8);
      env.wait_cycles(SETTLE);
      management_on = 0;
      while (management_running) env.wait_cycles(1);

      // every station present on its port
      missing = 0;
      wrong   = 0;
      for (int i = 0; i < STATIONS; i++) begin
        bit          found;
        logic [31:0] entry;
        fdb_lookup(table_key(1, new_station(phase, i)), 0, found, entry);
        if (!found) begin
          missing++;
          $display("phase %0d: station %012h from port %0d not in the FDB", phase,
                   new_station(phase, i), i % NUM_PORTS);
        end else if (entry[3:0] != 4'(i % NUM_PORTS) || !entry[10]) begin
          wrong++;
          env.error($sformatf("phase %0d: station %012h has entry %03h, expected port %0d",
                              phase, new_station(phase, i), entry[10:0], i % NUM_PORTS));
        end
      end
      env.read(FWD_LEARN_OVERFLOW, overflow);
      env.read(FWD_LEARN_FULL, full);
      $display("fdb_learn_race phase %0d: %0d lookups alongside, checked until %0d ns later",
               phase, commands, ($time - start_ps - longint'(STATIONS - 1) * SPACING_PS) / 1000);
      check(missing <= overflow + full,
            $sformatf("phase %0d: %0d of %0d stations missing, LEARN_OVERFLOW %0d, LEARN_FULL %0d",
                      phase, missing, STATIONS, overflow, full));
      // one frame in 112 cycles is well within the learning rate
      check(overflow == 0, $sformatf("phase %0d: LEARN_OVERFLOW %0d", phase, overflow));
      env.drain();

      // unicast to every station, which the model sends to its port alone
      env.wait_cycles(int'(model.race_ps / 2222) + 100);
      start_ps = $time;
      for (int i = 0; i < STATIONS; i++) begin
        arn_frame item;
        int       port;
        port              = (i + 1) % NUM_PORTS;
        item              = build_frame(new_station(phase, i), station(port, 0), 64);
        item.ingress_port = port;
        item.ready_ps     = start_ps + longint'(i) * SPACING_PS;
        env.send(item);
      end
      env.drain();
      env.wait_cycles(int'(model.race_ps / 2222) + 100);
    endtask

    virtual task run();
      env.axil.max_delay = 0;
      env.wait_cycles(100);
      learn_phase(0, 1);
      env.settings.set_aging(1);
      learn_phase(1, 0);
      env.check_counters();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // table_windows: status, results, stash locations and refused values of
  // every table window
  // ---------------------------------------------------------------------------
  class arn_test_table_windows extends arn_tb_table_test;
    localparam int FDB_COMMANDS    = 160;
    localparam int WINDOW_COMMANDS = 40;
    localparam int STASH_KEYS      = 2 * BUCKET_SLOTS + 2;

    function new(arn_tb_env test_env);
      super.new(test_env, 400_000);
    endfunction

    // -------------------------------------------------------------------------
    // FDB window, aging visits every 32 cycles
    // -------------------------------------------------------------------------
    task fdb_insert(logic [59:0] key, int port, bit is_static);
      logic [31:0] status;
      logic [31:0] entry;
      logic [31:0] index;
      bit          found;
      int          here;
      string       what;
      what = $sformatf("FDB insert of %015h", key);
      here = fdb_table.insert(key, (32'(is_static) << 8) | 32'(port), found);
      fdb_key(key);
      env.write(FWD_FDB_ENTRY, (32'(is_static) << 8) | 32'(port));
      jitter();
      env.write(FWD_FDB_CMD, 1);
      finish_command(FWD_FDB_CMD, what, status);
      env.read(FWD_FDB_ENTRY, entry);
      env.read(FWD_FDB_INDEX, index);
      check(status[3:2] == {here < 0, found},
            $sformatf("%s: status %08h at done, expected FOUND %0d FULL %0d", what, status, found,
                      here < 0));
      if (here < 0) return;
      check(entry[10:0] == 11'(ENTRY_VALID | ENTRY_AGE | (32'(is_static) << 8) | 32'(port)),
            $sformatf("%s: FDB_ENTRY %03h at done, expected valid, age, static %0d, port %0d",
                      what, entry[10:0], is_static, port));
      check(index[13:0] == 14'(here), $sformatf("%s: FDB_INDEX %04h at done, expected %04h", what,
                                              index[13:0], here));
    endtask

    task fdb_window();
      logic [59:0] keys[$];
      env.settings.set_aging(1);
      command_jitter = 32;
      for (int n = 0; n < FDB_COMMANDS / 2; n++) begin
        logic [59:0] key;
        bit          found;
        logic [31:0] entry;
        logic [31:0] expected;
        logic [31:0] mask;
        int          pick;
        key = table_key($urandom_range(1, 4094), random_mac());
        keys.push_back(key);
        fdb_insert(key, $urandom_range(0, NUM_PORTS), n % 2);
        pick = $urandom_range(0, keys.size() - 1);
        fdb_lookup(keys[pick], 1, found, entry);
        expected = ENTRY_VALID | ENTRY_AGE | fdb_table.value_at(fdb_table.find(keys[pick]));
        // a visit clears the age bit of a dynamic entry
        mask     = expected[8] ? 32'h7FF : 32'h7FF & ~ENTRY_AGE;
        check((entry & mask) == (expected & mask),
              $sformatf("FDB lookup of %015h: FDB_ENTRY %03h at done, expected %03h", keys[pick],
                        entry[10:0], expected[10:0]));
      end
      command_jitter = 0;
      env.settings.set_aging(0);
    endtask

    // -------------------------------------------------------------------------
    // VLAN window
    // -------------------------------------------------------------------------
    task vlan_data(logic [31:0] member, logic [31:0] untagged, logic [31:0] learn);
      env.write(FWD_VLAN_MEMBER, member);
      env.write(FWD_VLAN_UNTAGGED, untagged);
      env.write(FWD_VLAN_LEARN, learn);
    endtask

    task vlan_window();
      localparam logic [31:0] MASK = (32'h1 << NUM_DEST) - 1;
      logic [31:0] status;
      for (int n = 0; n < WINDOW_COMMANDS / 2; n++) begin
        int          vid;
        logic [31:0] member;
        logic [31:0] untagged;
        logic [31:0] learn;
        string       what;
        vid      = $urandom_range(2, 4094);
        member   = $urandom & MASK;
        untagged = $urandom & MASK;
        learn    = $urandom_range(0, 1);
        what     = $sformatf("VLAN %0d", vid);
        env.write(FWD_VLAN_INDEX, vid);
        vlan_data(member, untagged, learn);
        env.write(FWD_VLAN_CMD, 2);
        finish_command(FWD_VLAN_CMD, {what, " write"}, status);
        vlan_data(~member & MASK, ~untagged & MASK, ~learn & 1);
        env.write(FWD_VLAN_CMD, 1);
        finish_command(FWD_VLAN_CMD, {what, " read"}, status);
        compare(FWD_VLAN_MEMBER, member, '1, {what, " read"});
        compare(FWD_VLAN_UNTAGGED, untagged, '1, {what, " read"});
        compare(FWD_VLAN_LEARN, learn, '1, {what, " read"});
      end
    endtask

    // -------------------------------------------------------------------------
    // Stream identification window, shadow bank
    // -------------------------------------------------------------------------
    task sid_key(logic [59:0] key);
      env.write(FWD_SID_MAC_LO, key[31:0]);
      env.write(FWD_SID_MAC_HI, {4'h0, key[59:48], key[47:32]});
    endtask

    task sid_insert(logic [59:0] key, int handle);
      logic [31:0] status;
      logic [31:0] index;
      bit          found;
      int          here;
      string       what;
      what = $sformatf("SID insert of %015h", key);
      here = sid_table.insert(key, handle, found);
      sid_key(key);
      env.write(FWD_SID_HANDLE, handle);
      env.write(FWD_SID_CMD, 1);
      finish_command(FWD_SID_CMD, what, status);
      env.read(FWD_SID_INDEX, index);
      check(status[3:2] == {here < 0, found},
            $sformatf("%s: status %08h at done, expected FOUND %0d FULL %0d", what, status, found,
                      here < 0));
      if (here >= 0) begin
        check(index[13:0] == 14'(here), $sformatf("%s: SID_INDEX %04h at done, expected %04h",
                                                what, index[13:0], here));
      end
    endtask

    task sid_lookup(logic [59:0] key, output bit found);
      logic [31:0] status;
      logic [31:0] index;
      logic [31:0] handle;
      int          here;
      string       what;
      what = $sformatf("SID lookup of %015h", key);
      here = sid_table.find(key);
      sid_key(key);
      env.write(FWD_SID_HANDLE, NUM_STREAMS - 1);
      env.write(FWD_SID_CMD, 3);
      finish_command(FWD_SID_CMD, what, status);
      env.read(FWD_SID_INDEX, index);
      env.read(FWD_SID_HANDLE, handle);
      found = status[2];
      check(found == (here >= 0), $sformatf("%s: status %08h at done, expected FOUND %0d", what,
                                            status, here >= 0));
      if (here < 0) return;
      check(handle == 32'(sid_table.value_at(here)),
            $sformatf("%s: SID_HANDLE %0d at done, expected %0d", what, handle,
                      sid_table.value_at(here)));
      check(index[13:0] == 14'(here), $sformatf("%s: SID_INDEX %04h at done, expected %04h", what,
                                              index[13:0], here));
    endtask

    task sid_window();
      logic [59:0] keys[$];
      bit          found;
      for (int n = 0; n < WINDOW_COMMANDS / 2; n++) begin
        logic [59:0] key;
        key = table_key($urandom_range(1, 4094), random_mac());
        keys.push_back(key);
        sid_insert(key, $urandom_range(0, NUM_STREAMS - 1));
        sid_lookup(keys[$urandom_range(0, keys.size() - 1)], found);
      end
    endtask

    // Keys that share both buckets. The hash is linear over GF(2), so a base
    // key XORed with any combination of MAC bits whose bucket bits cancel
    // lands in the same two buckets. The group bit is left out.
    function void colliding_keys(logic [59:0] base, int count, ref logic [59:0] keys[$]);
      localparam int BITS = 2 * SID_BUCKET_BITS;
      logic [BITS-1:0] basis_value[BITS];
      logic [47:0]     basis_mac[BITS];
      bit              basis_set[BITS];
      keys.delete();
      keys.push_back(base);
      foreach (basis_set[b]) basis_set[b] = 0;
      for (int i = 0; i < 48 && keys.size() < count; i++) begin
        logic [31:0]     remainder;
        logic [BITS-1:0] value;
        logic [47:0]     mac;
        if (i == 40) continue;
        remainder = table_hash({12'h0, 48'h1 << i});
        value     = {remainder[16+:SID_BUCKET_BITS], remainder[0+:SID_BUCKET_BITS]};
        mac       = 48'h1 << i;
        for (int b = BITS - 1; b >= 0; b--) begin
          if (value[b] && basis_set[b]) begin
            value ^= basis_value[b];
            mac   ^= basis_mac[b];
          end
        end
        if (value == '0) begin
          keys.push_back(base ^ {12'h0, mac});
        end else begin
          for (int b = BITS - 1; b >= 0; b--) begin
            if (value[b]) begin
              basis_set[b]   = 1;
              basis_value[b] = value;
              basis_mac[b]   = mac;
              break;
            end
          end
        end
      end
    endfunction

    task sid_stash();
      logic [59:0] keys[$];
      bit          found;
      colliding_keys(table_key(7, 48'h02_5A_00_00_00_10), STASH_KEYS, keys);
      check(keys.size() == STASH_KEYS, $sformatf("only %0d colliding keys found", keys.size()));
      foreach (keys[k]) begin
        check(sid_table.bucket(0, keys[k]) == sid_table.bucket(0, keys[0]) &&
              sid_table.bucket(1, keys[k]) == sid_table.bucket(1, keys[0]),
              $sformatf("key %015h does not share the buckets of %015h", keys[k], keys[0]));
      end
      foreach (keys[k]) sid_insert(keys[k], 100 + k);
      check(sid_table.find(keys[STASH_KEYS - 2]) == 32'h2000 &&
            sid_table.find(keys[STASH_KEYS - 1]) == 32'h2001,
            "the last two colliding keys are not expected in stash entries 0 and 1");
      foreach (keys[k]) sid_lookup(keys[k], found);
    endtask

    // -------------------------------------------------------------------------
    // Stream filter window, shadow bank
    // -------------------------------------------------------------------------
    localparam int SF_FIELDS = 6;

    function logic [31:0] sf_mask(int field);
      case (field)
        0: return 32'h8000_00FF;
        1: return 32'h8000_01FF;
        2: return 32'h8000_3FFF;
        3: return 32'hC000_00FF;
        default: return (32'h1 << NUM_DEST) - 1;
      endcase
    endfunction

    task sf_data(logic [31:0] values[SF_FIELDS]);
      for (int f = 0; f < SF_FIELDS; f++) env.write(FWD_SF_GATE + 24'(4 * f), values[f]);
    endtask

    task sf_compare(logic [31:0] values[SF_FIELDS], string what);
      for (int f = 0; f < SF_FIELDS; f++) compare(FWD_SF_GATE + 24'(4 * f), values[f], '1, what);
    endtask

    task sf_window();
      logic [31:0] status;
      for (int n = 0; n < WINDOW_COMMANDS / 2; n++) begin
        int          handle;
        logic [31:0] values[SF_FIELDS];
        logic [31:0] other[SF_FIELDS];
        string       what;
        handle = $urandom_range(0, NUM_STREAMS - 1);
        what   = $sformatf("stream filter %0d", handle);
        for (int f = 0; f < SF_FIELDS; f++) begin
          values[f] = $urandom & sf_mask(f);
          other[f]  = ~values[f] & sf_mask(f);
        end
        env.write(FWD_SF_INDEX, handle);
        sf_data(values);
        env.write(FWD_SF_CMD, 2);
        finish_command(FWD_SF_CMD, {what, " write"}, status);
        sf_data(other);
        env.write(FWD_SF_CMD, 1);
        finish_command(FWD_SF_CMD, {what, " read"}, status);
        sf_compare(values, {what, " read"});
      end
    endtask

    // -------------------------------------------------------------------------
    // Stream gate, gate list pool and meter windows
    // -------------------------------------------------------------------------
    localparam int GATE_FIELDS  = 7;
    localparam int POOL_FIELDS  = 2;
    localparam int METER_FIELDS = 5;

    function logic [31:0] gate_value(int field);
      case (field)
        0: return $urandom & 32'h1F;
        1: return ($urandom & 32'h3FF) | (32'($urandom_range(0, 1024)) << 16);
        4: return $urandom_range(0, 999_999_999);
        5: return $urandom;
        6: return $urandom & 32'hFFFF;
        default: return $urandom_range(1000, 999_999_999);
      endcase
    endfunction

    function logic [31:0] pool_value(int field);
      return field == 0 ? ($urandom & 32'h1F) : $urandom_range(1000, 999_999_999);
    endfunction

    function logic [31:0] meter_value(int field);
      case (field)
        1, 3: return $urandom & 32'hFF_FFFF;
        4: return $urandom & 32'hF;
        default: return $urandom & 32'hF_FFFF;
      endcase
    endfunction

    // One write and one read of a window at a random index, with the window
    // registers changed in between
    task psfp_window(string name, logic [23:0] index_address, int index_count,
                     logic [23:0] first_field, int fields, logic [23:0] command_address);
      logic [31:0] status;
      for (int n = 0; n < WINDOW_COMMANDS / 2; n++) begin
        int          index;
        logic [31:0] values[$];
        string       what;
        index = $urandom_range(0, index_count - 1);
        what  = $sformatf("%s %0d", name, index);
        for (int f = 0; f < fields; f++) begin
          case (name)
            "gate":  values.push_back(gate_value(f));
            "pool":  values.push_back(pool_value(f));
            default: values.push_back(meter_value(f));
          endcase
        end
        env.write(index_address, index);
        foreach (values[f]) env.write(first_field + 24'(4 * f), values[f]);
        env.write(command_address, 2);
        finish_command(command_address, {what, " write"}, status);
        foreach (values[f]) env.write(first_field + 24'(4 * f), 32'h0);
        env.write(command_address, 1);
        finish_command(command_address, {what, " read"}, status);
        foreach (values[f]) compare(first_field + 24'(4 * f), values[f], '1, {what, " read"});
      end
    endtask

    // -------------------------------------------------------------------------
    // Refused command values
    // -------------------------------------------------------------------------
    // The value must be answered with SLVERR and leave the status and the
    // window registers as they were. The callers check the table afterwards
    // and write the stored entry again before each value, so that an effect
    // shows against the value that caused it.
    task refuse(logic [23:0] address, logic [31:0] value, logic [23:0] registers[$],
                string what);
      logic [31:0] saved[$];
      logic [31:0] status_before;
      logic [31:0] status;
      env.read(address, status_before);
      foreach (registers[r]) begin
        logic [31:0] data;
        env.read(registers[r], data);
        saved.push_back(data);
      end
      env.write(address, value, RESP_SLVERR);
      env.wait_cycles(16);
      wait_idle(address, status);
      check(status == status_before,
            $sformatf("%s: value %08h changed the status from %08h to %08h", what, value,
                      status_before, status));
      foreach (registers[r]) begin
        compare(registers[r], saved[r], '1, $sformatf("%s: after value %08h", what, value));
      end
    endtask

    // Undoes the effect of a value that acted, so later values start clean
    task fdb_command(logic [59:0] key, int command);
      logic [31:0] status;
      int          here;
      here = fdb_table.find(key);
      fdb_key(key);
      env.write(FWD_FDB_ENTRY, here >= 0 ? 32'(fdb_table.value_at(here)) : 32'h0);
      env.write(FWD_FDB_CMD, command);
      wait_done(FWD_FDB_CMD, "FDB repair", status);
    endtask

    task sid_command(logic [59:0] key, int command);
      logic [31:0] status;
      int          here;
      here = sid_table.find(key);
      sid_key(key);
      if (here >= 0) env.write(FWD_SID_HANDLE, sid_table.value_at(here));
      env.write(FWD_SID_CMD, command);
      wait_done(FWD_SID_CMD, "SID repair", status);
    endtask

    task fdb_refusals();
      localparam logic [31:0] VALUES[7] = '{32'h0, 32'h5, 32'h9, 32'hA, 32'hB, 32'h8000_0001,
                                            32'h4000_0003};
      logic [59:0] absent;
      logic [59:0] present;
      logic [23:0] registers[$];
      bit          found;
      logic [31:0] entry;
      absent  = table_key(1, 48'h02_5E_00_00_00_01);
      present = table_key(1, 48'h02_5E_00_00_00_02);
      fdb_insert(present, 3, 1);
      registers = '{FWD_FDB_ENTRY, FWD_FDB_INDEX, FWD_FDB_MAC_LO, FWD_FDB_MAC_HI};
      foreach (VALUES[v]) begin
        logic [59:0] key;
        key = VALUES[v][1:0] == 2'd2 ? present : absent;
        fdb_key(key);
        env.write(FWD_FDB_ENTRY, 32'h105);
        env.write(FWD_FDB_INDEX, 32'h2A5A);
        refuse(FWD_FDB_CMD, VALUES[v], registers, "FDB_CMD");
        fdb_lookup(absent, 0, found, entry);
        check(!found, $sformatf("FDB_CMD value %08h inserted the key", VALUES[v]));
        if (found) fdb_command(absent, 2);
        fdb_lookup(present, 0, found, entry);
        check(found, $sformatf("FDB_CMD value %08h deleted the key", VALUES[v]));
        if (!found) fdb_command(present, 1);
      end
    endtask

    task vlan_refusals();
      localparam logic [31:0] VALUES[6] = '{32'h0, 32'h5, 32'h6, 32'h102, 32'h8000_0001,
                                            32'h8000_0002};
      localparam int          VID       = 100;
      logic [23:0] registers[$];
      logic [31:0] status;
      registers = '{FWD_VLAN_MEMBER, FWD_VLAN_UNTAGGED, FWD_VLAN_LEARN, FWD_VLAN_INDEX};
      env.write(FWD_VLAN_INDEX, VID);
      foreach (VALUES[v]) begin
        vlan_data(32'h0A5, 32'h021, 32'h1);
        env.write(FWD_VLAN_CMD, 2);
        wait_done(FWD_VLAN_CMD, "VLAN write", status);
        vlan_data(32'h15A, 32'h0C0, 32'h0);
        refuse(FWD_VLAN_CMD, VALUES[v], registers, "VLAN_CMD");
        env.write(FWD_VLAN_CMD, 1);
        wait_done(FWD_VLAN_CMD, "VLAN read", status);
        compare(FWD_VLAN_MEMBER, 32'h0A5, '1, $sformatf("VLAN %0d after value %08h", VID,
                                                        VALUES[v]));
        compare(FWD_VLAN_UNTAGGED, 32'h021, '1, $sformatf("VLAN %0d after value %08h", VID,
                                                          VALUES[v]));
      end
    endtask

    task sid_refusals();
      localparam logic [31:0] VALUES[7] = '{32'h0, 32'h4, 32'h5, 32'h6, 32'h102, 32'h8000_0001,
                                            32'h8000_0003};
      logic [59:0] absent;
      logic [59:0] present;
      logic [23:0] registers[$];
      bit          found;
      absent  = table_key(9, 48'h02_5E_00_00_01_01);
      present = table_key(9, 48'h02_5E_00_00_01_02);
      sid_insert(present, 77);
      registers = '{FWD_SID_HANDLE, FWD_SID_INDEX, FWD_SID_MAC_LO, FWD_SID_MAC_HI};
      foreach (VALUES[v]) begin
        sid_key(VALUES[v][1:0] == 2'd2 ? present : absent);
        env.write(FWD_SID_HANDLE, 55);
        refuse(FWD_SID_CMD, VALUES[v], registers, "SID_CMD");
        sid_lookup(absent, found);
        if (found) sid_command(absent, 2);
        sid_lookup(present, found);
        if (!found) sid_command(present, 1);
      end
    endtask

    task sf_refusals();
      localparam logic [31:0] VALUES[6] = '{32'h0, 32'h3, 32'h5, 32'h102, 32'h8000_0001,
                                            32'h8000_0002};
      localparam int          HANDLE    = 9;
      logic [31:0] stored[SF_FIELDS];
      logic [31:0] other[SF_FIELDS];
      logic [23:0] registers[$];
      logic [31:0] status;
      for (int f = 0; f < SF_FIELDS; f++) begin
        stored[f] = 32'h5 & sf_mask(f);
        other[f]  = 32'hA & sf_mask(f);
        registers.push_back(FWD_SF_GATE + 24'(4 * f));
      end
      env.write(FWD_SF_INDEX, HANDLE);
      foreach (VALUES[v]) begin
        sf_data(stored);
        env.write(FWD_SF_CMD, 2);
        wait_done(FWD_SF_CMD, "stream filter write", status);
        sf_data(other);
        refuse(FWD_SF_CMD, VALUES[v], registers, "SF_CMD");
        env.write(FWD_SF_CMD, 1);
        wait_done(FWD_SF_CMD, "stream filter read", status);
        sf_compare(stored, $sformatf("stream filter %0d after value %08h", HANDLE, VALUES[v]));
      end
    endtask

    task psfp_refusals(string name, logic [23:0] index_address, int index,
                       logic [23:0] first_field, logic [31:0] stored[$], logic [31:0] other[$],
                       logic [23:0] command_address);
      localparam logic [31:0] VALUES[6] = '{32'h0, 32'h4, 32'h5, 32'h6, 32'h8000_0001,
                                            32'h8000_0002};
      logic [23:0] registers[$];
      logic [31:0] status;
      foreach (stored[f]) registers.push_back(first_field + 24'(4 * f));
      env.write(index_address, index);
      foreach (VALUES[v]) begin
        foreach (stored[f]) env.write(first_field + 24'(4 * f), stored[f]);
        env.write(command_address, 2);
        wait_done(command_address, {name, " write"}, status);
        foreach (other[f]) env.write(first_field + 24'(4 * f), other[f]);
        refuse(command_address, VALUES[v], registers, $sformatf("%s command", name));
        env.write(command_address, 1);
        wait_done(command_address, {name, " read"}, status);
        foreach (stored[f]) begin
          compare(first_field + 24'(4 * f), stored[f], '1,
                  $sformatf("%s %0d after value %08h", name, index, VALUES[v]));
        end
      end
    endtask

    // FRER commands are answered once carried out, so a refused value is
    // seen only in the response and the settings
    task frer_refusals();
      localparam logic [31:0] RCVY_VALUES[5]   = '{32'h0, 32'h4, 32'h5, 32'h8000_0001,
                                                   32'h8000_0002};
      localparam logic [31:0] SEQGEN_VALUES[5] = '{32'h0, 32'h3, 32'h5, 32'h8000_0001,
                                                   32'h8000_0002};
      localparam int          FUNCTION          = 5;
      localparam int          GENERATOR         = 12;
      env.write(FRER_RCVY_INDEX, FUNCTION);
      foreach (RCVY_VALUES[v]) begin
        env.write(FRER_RCVY_CONFIG_REG, 32'h0000_0A01);
        env.write(FRER_RCVY_COMMAND, 1);
        env.write(FRER_RCVY_CONFIG_REG, 32'h0000_1400);
        env.write(FRER_RCVY_COMMAND, RCVY_VALUES[v], RESP_SLVERR);
        compare(FRER_RCVY_CONFIG_REG, 32'h0000_1400, '1,
                $sformatf("RCVY_CONFIG after RCVY_COMMAND value %08h", RCVY_VALUES[v]));
        env.write(FRER_RCVY_COMMAND, 2);
        compare(FRER_RCVY_CONFIG_REG, 32'h0000_0A01, '1,
                $sformatf("function %0d settings after RCVY_COMMAND value %08h", FUNCTION,
                          RCVY_VALUES[v]));
      end
      env.write(FRER_SEQGEN_INDEX, GENERATOR);
      foreach (SEQGEN_VALUES[v]) begin
        env.write(FRER_SEQGEN_VALUE, 32'h1234);
        env.write(FRER_SEQGEN_COMMAND, 1);
        env.write(FRER_SEQGEN_VALUE, 32'hBEEF);
        env.write(FRER_SEQGEN_COMMAND, SEQGEN_VALUES[v], RESP_SLVERR);
        compare(FRER_SEQGEN_VALUE, 32'hBEEF, '1,
                $sformatf("SEQGEN_VALUE after SEQGEN_COMMAND value %08h", SEQGEN_VALUES[v]));
        env.write(FRER_SEQGEN_COMMAND, 2);
        compare(FRER_SEQGEN_VALUE, 32'h1234, '1,
                $sformatf("generator %0d after SEQGEN_COMMAND value %08h", GENERATOR,
                          SEQGEN_VALUES[v]));
      end
    endtask

    virtual task run();
      int errors_before;
      env.axil.max_delay = 0;
      env.wait_cycles(100);

      errors_before = env.errors;
      fdb_window();
      $display("table_windows: FDB window, %0d commands, %0d errors", FDB_COMMANDS,
               env.errors - errors_before);
      errors_before = env.errors;
      sid_stash();
      $display("table_windows: stash locations, %0d errors", env.errors - errors_before);

      errors_before = env.errors;
      vlan_window();
      sid_window();
      sf_window();
      psfp_window("gate", PSFP_GATE_INDEX, 256, PSFP_GATE_CTRL, GATE_FIELDS, PSFP_GATE_CMD);
      psfp_window("pool", PSFP_POOL_INDEX, 1024, PSFP_POOL_STATE, POOL_FIELDS, PSFP_POOL_CMD);
      psfp_window("meter", PSFP_METER_INDEX, 512, PSFP_METER_CIR, METER_FIELDS, PSFP_METER_CMD);
      $display("table_windows: VLAN, SID, SF, gate, pool and meter windows, %0d errors",
               env.errors - errors_before);

      errors_before = env.errors;
      fdb_refusals();
      vlan_refusals();
      sid_refusals();
      sf_refusals();
      psfp_refusals("gate", PSFP_GATE_INDEX, 17, PSFP_GATE_CTRL,
                    '{32'h5, 32'h0004_0003, 32'd200_000, 32'd1_000, 32'd5_000, 32'd7, 32'd0},
                    '{32'h2, 32'h0002_0001, 32'd300_000, 32'd2_000, 32'd6_000, 32'd8, 32'd1},
                    PSFP_GATE_CMD);
      psfp_refusals("pool", PSFP_POOL_INDEX, 33, PSFP_POOL_STATE, '{32'h11, 32'd40_000},
                    '{32'h0E, 32'd50_000}, PSFP_POOL_CMD);
      psfp_refusals("meter", PSFP_METER_INDEX, 65, PSFP_METER_CIR,
                    '{32'd466_034, 32'd3_000, 32'd1_000, 32'd4_000, 32'h3},
                    '{32'd1_000, 32'd2_000, 32'd3_000, 32'd5_000, 32'hC},
                    PSFP_METER_CMD);
      frer_refusals();
      $display("table_windows: refused command values, %0d errors", env.errors - errors_before);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------
  function automatic arn_tb_test create_table_test(string name, arn_tb_env env);
    arn_test_fdb_learn_race fdb_learn_race;
    arn_test_table_windows  table_windows;
    case (name)
      "fdb_learn_race": begin fdb_learn_race = new(env); return fdb_learn_race; end
      "table_windows":  begin table_windows = new(env);  return table_windows;  end
      default:          return null;
    endcase
  endfunction

endpackage

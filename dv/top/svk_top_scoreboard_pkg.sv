// ============================================================================
// svk_top_scoreboard_pkg.sv : per-carrier packet scoreboard
// ============================================================================

package svk_top_scoreboard_pkg;

  localparam int unsigned PACKET_BYTES = 188;

  typedef logic [7:0] packet_t[PACKET_BYTES];

  class svk_carrier_scoreboard;
    int unsigned carrier;
    packet_t     expected[$];
    bit          tuser_expected[int unsigned];
    int unsigned tuser_seen;
    bit          gaps_allowed;
    int unsigned gaps;
    int unsigned flagged;
    int unsigned flagged_pending;
    int unsigned skipped;
    int unsigned lost;
    int unsigned extra;
    int          first_index;
    bit          identical;
    bit          aligned;
    int unsigned next_index;
    int unsigned good_total;
    int unsigned good_aligned;
    int unsigned bad_before_lock;
    int unsigned bad_limit;
    int unsigned errors;
    string       first_error;
    int          last_index;

    function new(int unsigned carrier_number);
      carrier         = carrier_number;
      identical       = 1'b0;
      bad_limit       = 0;
      errors          = 0;
      first_error     = "";
      good_total      = 0;
      tuser_seen      = 0;
      gaps_allowed    = 1'b0;
      gaps            = 0;
      flagged         = 0;
      flagged_pending = 0;
      skipped         = 0;
      lost            = 0;
      extra           = 0;
      last_index      = -1;
      resync();
    endfunction

    function void resync();
      aligned         = 1'b0;
      next_index      = 0;
      good_aligned    = 0;
      bad_before_lock = 0;
      first_index     = -1;
    endfunction

    function void fail(string reason);
      errors++;
      if (first_error == "") first_error = reason;
      $display("[%0t] scoreboard carrier %0d: %s", $time, carrier, reason);
    endfunction

    function bit equal(input packet_t left, int unsigned index);
      for (int unsigned k = 0; k < PACKET_BYTES; k++) begin
        if (left[k] != expected[index][k]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int find(input packet_t received);
      for (int unsigned index = 0; index < expected.size(); index++) begin
        if (equal(received, index)) return int'(index);
      end
      return -1;
    endfunction

    function int first_difference(input packet_t received, int unsigned index);
      for (int unsigned k = 0; k < PACKET_BYTES; k++) begin
        if (received[k] != expected[index][k]) return int'(k);
      end
      return -1;
    endfunction

    // Loads one packet per line, 188 hex bytes separated by spaces.
    function void load(string path);
      int      fd;
      int      code;
      packet_t packet;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return;
      end
      forever begin
        for (int unsigned k = 0; k < PACKET_BYTES; k++) begin
          code = $fscanf(fd, "%h", packet[k]);
          if (code != 1) break;
        end
        if (code != 1) break;
        expected.push_back(packet);
      end
      $fclose(fd);
      $display("scoreboard carrier %0d: %0d expected packets from %s", carrier,
               expected.size(), path);
    endfunction

    // Indices of packets sent with more byte errors than the code corrects,
    // one per line. These must arrive in their place with TUSER set.
    function void load_tuser(string path);
      int          fd;
      int unsigned index;
      tuser_expected.delete();
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return;
      end
      while ($fscanf(fd, "%d", index) == 1) tuser_expected[index] = 1'b1;
      $fclose(fd);
    endfunction

    // Places one packet. last_index is left at the transmitted index that the
    // packet takes, or -1 where it takes none.
    function void receive(input packet_t received, bit uncorrectable);
      int index;
      last_index = -1;
      if (expected.size() == 0) begin
        fail("packet on a carrier with no expected stream");
        return;
      end
      if (uncorrectable) begin
        if (aligned && tuser_expected.exists(next_index)) begin
          tuser_seen++;
          last_index = int'(next_index);
          next_index++;
        end else if (gaps_allowed) begin
          gaps++;
          if (aligned) begin
            flagged++;
            flagged_pending++;
          end
        end else if (aligned) fail($sformatf("TUSER set on packet %0d after lock", next_index));
        else if (++bad_before_lock > bad_limit)
          fail($sformatf("%0d TUSER packets before the first good one", bad_before_lock));
        return;
      end
      good_total++;
      if (identical) begin
        if (!equal(received, 0))
          fail($sformatf("identical-payload packet differs at byte %0d",
                         first_difference(received, 0)));
        else begin
          aligned = 1'b1;
          good_aligned++;
          last_index = 0;
        end
        return;
      end
      if (aligned) begin
        if (next_index >= expected.size()) begin
          fail("packet after the end of the expected stream");
          return;
        end
        if (tuser_expected.exists(next_index)) begin
          fail($sformatf("packet %0d arrived without TUSER, sent uncorrectable", next_index));
          next_index++;
          return;
        end
        if (equal(received, next_index)) begin
          // flagged packets that took no index of the sequence were inserted
          extra += flagged_pending;
          flagged_pending = 0;
          last_index = int'(next_index);
          next_index++;
          good_aligned++;
          return;
        end
        index = find(received);
        // Where the channel is disturbed on purpose, packets may be lost but
        // every good one must still be the transmitter's, in order.
        if (gaps_allowed && index > int'(next_index)) begin
          gaps += index - next_index;
          skipped += index - next_index;
          if (index - int'(next_index) > int'(flagged_pending))
            lost += index - next_index - flagged_pending;
          else
            extra += flagged_pending - (index - next_index);
          flagged_pending = 0;
          next_index = index + 1;
          good_aligned++;
          last_index = index;
          return;
        end
        if (index < 0)
          fail($sformatf("packet %0d differs at byte %0d and matches no expected packet",
                         next_index, first_difference(received, next_index)));
        else
          fail($sformatf("expected packet %0d, received packet %0d (lost or reordered)",
                         next_index, index));
        next_index = (index < 0) ? next_index + 1 : index + 1;
        return;
      end
      index = find(received);
      if (index < 0) begin
        fail("first good packet matches no expected packet");
        return;
      end
      $display("[%0t] scoreboard carrier %0d: aligned at packet %0d after %0d TUSER packets",
               $time, carrier, index, bad_before_lock);
      aligned      = 1'b1;
      last_index   = index;
      first_index  = index;
      next_index   = index + 1;
      good_aligned = 1;
    endfunction
  endclass

endpackage

// Byte-map reference model of the SACK scoreboard rules
//
// Sequence numbers are held as offsets from SND.UNA, and every rule is
// evaluated byte by byte from its text in the interface specification, with
// no use of the design's range arithmetic.
package loss_ref_pkg;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;

  class loss_ref;
    seq_t una;
    int unsigned flight;
    int unsigned smss;
    int unsigned dupthresh;
    seq_range_t ranges[$];
    bit sacked[];
    int unsigned sacked_above[];
    int unsigned ranges_above[];

    function int unsigned off(seq_t s);
      return s - una;
    endfunction

    // Builds the byte map; ranges that start below SND.UNA count from SND.UNA
    function void build();
      sacked = new[flight];
      sacked_above = new[flight + 1];
      ranges_above = new[flight + 1];
      foreach (sacked[b]) sacked[b] = 1'b0;
      foreach (ranges[r]) begin
        int left;
        int right;
        left = int'(ranges[r].left - una);
        right = int'(ranges[r].right - una);
        if (left < 0) left = 0;
        for (int b = left; b < right && b < int'(flight); b++) sacked[b] = 1'b1;
      end
      sacked_above[flight] = 0;
      for (int b = int'(flight) - 1; b >= 0; b--) begin
        sacked_above[b] = sacked_above[b+1] + (b + 1 < int'(flight) && sacked[b+1] ? 1 : 0);
      end
      for (int b = 0; b <= int'(flight); b++) begin
        ranges_above[b] = 0;
        foreach (ranges[r]) begin
          if (int'(ranges[r].left - una) > b) ranges_above[b]++;
        end
      end
    endfunction

    // IsLost of an unSACKed byte at offset b
    function bit is_lost(int unsigned b);
      if (sacked[b]) return 1'b0;
      return sacked_above[b] > (dupthresh == 0 ? 0 : dupthresh - 1) * smss ||
          ranges_above[b] >= dupthresh;
    endfunction

    function int unsigned sacked_total();
      int unsigned n = 0;
      foreach (sacked[b]) n += sacked[b];
      return n;
    endfunction

    // Highest lost byte plus one, or -1 when none is lost
    function int lost_top();
      for (int b = int'(flight) - 1; b >= 0; b--) begin
        if (is_lost(b)) return b + 1;
      end
      return -1;
    endfunction

    function int unsigned lost_count();
      int unsigned n = 0;
      foreach (sacked[b]) n += is_lost(b);
      return n;
    endfunction

    // Lost bytes must form a prefix of the unSACKed bytes
    function bit lost_is_prefix();
      int top;
      top = lost_top();
      for (int b = 0; b < top; b++) begin
        if (!sacked[b] && !is_lost(b)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Summary in the design's encoding: every hole below lost_edge is lost
    function sack_sum_t summary();
      sack_sum_t sum;
      int top;
      sum = '0;
      top = lost_top();
      sum.sacked_bytes = sacked_total();
      if (top >= 0) begin
        int edge_off;
        edge_off = top;
        while (edge_off < int'(flight) && !sacked[edge_off]) edge_off++;
        sum.lost_valid = 1'b1;
        sum.lost_edge = una + edge_off;
        sum.lost_bytes = lost_count();
      end
      return sum;
    endfunction

    // SetPipe with every byte below the frontier taken as retransmitted
    function longint pipe(int unsigned frontier_off);
      longint p = 0;
      for (int b = 0; b < int'(flight); b++) begin
        if (!sacked[b]) begin
          if (!is_lost(b)) p++;
          if (b < int'(frontier_off)) p++;
        end
      end
      return p;
    endfunction
  endclass

endpackage

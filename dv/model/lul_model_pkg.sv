// ============================================================================
// lul_model_pkg.sv : reference models of the cell, aligner and tracks
// ============================================================================
//
// lul_model
//   new()                                  zero parameters, no road enabled,
//                                          THRESHOLD 128, MIN_HITS 8, MIN_HT 0
//   set_params(image[464])                 PARAM window bytes in address order
//   set_road(index, base, slope, half_width, enable)
//                                          slope signed, 1/16 straw per layer
//   set_config(threshold, min_hits, min_ht)
//   score(layers, drift, tot, ht, score, decision)
//                                          one step per entry, ascending layers
//   event_words(crossing, mask, hits, words)
//                                          words is emptied, then filled with
//                                          the event's words by ascending road,
//                                          bank 0, flags 0, parity set
//   with_parity(w)                         static, sets bit 40
//   rhe(v, s)                              static, v / 2^s rounded half to even
//   crc16(data)                            static, CRC-16/CCITT-FALSE
//
// lul_align_model
//   new(orbit = 3564, window = 1)          state of the first cycle out of reset
//   set_enable(enable)                     ENABLE seen by later closes (reset 0)
//   min_hits                               MIN_HITS seen by closes (reset 8)
//   set_window(window), set_orbit(orbit)   committed WINDOW and ORBIT
//   cycle(bunch_reset, valid, hits)        once per clock, that cycle's inputs
//   after cycle():
//     event_closed                         a crossing closed in this cycle
//     event_valid                          the close makes an event
//     event_crossing, event_mask, event_hits[32]
//     drop_late, drop_order, drop_overflow, drop_discard, drop_flush
//                                          per layer, hits dropped this cycle
//     discard_count[32], flush_count[32]   how many, for the last two reasons
//     loss                                 the loss flag is set by this cycle
//     counter, closed                      crossing counter and closed pointer
//                                          as they will be in the next cycle
//     late_total, order_total, overflow_total, discard_total, flush_total,
//     layer_total[32]                      running counts, not saturated,
//                                          zeroed by clear_counts()
//
// lul_track_gen
//   new(seed)                              $urandom stream of its own, reseeds
//                                          the calling process on every call
//   crossing(base, slope, half_width, electron, crossing_number, valid, hits)
//                                          hits of one crossing on one road
//   track_layers                           layers of the last call that carry a
//                                          track hit, the others hold noise

package lul_model_pkg;

  import lul_pkg::*;

  localparam int ImageBytes  = 464;
  localparam int BufferDepth = 8;

  // ==========================================================================
  // Fixed-point cell and road matching
  // ==========================================================================

  class lul_model;

    int weight[Units][Gates][Inputs];  // unit, gate, input
    int bias[Units][Gates];
    int head_weight[Units];
    int head_bias;

    int road_base[Roads];
    int road_slope[Roads];
    int road_half_width[Roads];
    bit road_enable[Roads];

    int threshold;
    int min_hits;
    int min_ht;

    function new();
      byte unsigned image[ImageBytes];
      foreach (image[a]) image[a] = 0;
      set_params(image);
      for (int r = 0; r < Roads; r++) set_road(r, 0, 0, 0, 1'b0);
      set_config(128, 8, 0);
    endfunction

    function void set_params(byte unsigned image[ImageBytes]);
      for (int u = 0; u < Units; u++) begin
        for (int q = 0; q < Gates; q++) begin
          for (int k = 0; k < Inputs; k++) weight[u][q][k] = int'(byte'(image[56 * u + 4 * k + q]));
          bias[u][q] = int'(byte'(image[56 * u + 48 + q]));
        end
      end
      for (int j = 0; j < Units; j++) head_weight[j] = int'(byte'(image[448 + j]));
      head_bias = int'(byte'(image[456]));
    endfunction

    function void set_road(int index, int base, int slope, int half_width, bit enable);
      road_base[index]       = base & 'hFF;
      road_slope[index]      = int'(byte'(slope));
      road_half_width[index] = half_width & 'hF;
      road_enable[index]     = enable;
    endfunction

    function void set_config(int threshold, int min_hits, int min_ht);
      this.threshold = threshold & 'hFF;
      this.min_hits  = min_hits & 'h3F;
      this.min_ht    = min_ht & 'h3F;
    endfunction

    static function longint clip(longint value, longint low, longint high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    static function longint rhe(longint v, int s);
      longint quotient;
      longint remainder;
      longint half;
      if (s <= 0) return v;
      quotient  = v >>> s;
      remainder = v - (quotient <<< s);
      half      = longint'(1) <<< (s - 1);
      if (remainder > half || (remainder == half && quotient[0])) quotient++;
      return quotient;
    endfunction

    static function bit [15:0] crc16(byte unsigned data[$]);
      bit [15:0] crc = 16'hFFFF;
      foreach (data[i]) begin
        crc ^= {data[i], 8'h00};
        repeat (8) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
      return crc;
    endfunction

    static function lul_decision_t with_parity(lul_decision_t w);
      w.parity = 1'b0;
      w.parity = ^w;
      return w;
    endfunction

    function void score(int layers[$], int drift[$], int tot[$], int ht[$], output int score,
                        output bit decision);
      longint h[Units];
      longint c[Units];
      longint h_next[Units];
      longint x[InputsX];
      longint z[Gates];
      longint gate_i, gate_f, gate_g, gate_o;
      longint head;

      foreach (h[u]) begin
        h[u] = 0;
        c[u] = 0;
      end

      // one step per matched layer
      foreach (layers[s]) begin
        x[0] = (longint'(drift[s]) & 31) * 16;
        x[1] = (longint'(tot[s]) & 63) * 8;
        x[2] = (longint'(ht[s]) & 1) * 256;
        x[3] = (longint'(layers[s]) & 31) * 16;

        for (int u = 0; u < Units; u++) begin
          for (int q = 0; q < Gates; q++) begin
            z[q] = bias[u][q] * 512;
            for (int k = 0; k < InputsX; k++) z[q] += weight[u][q][k] * x[k];
            for (int j = 0; j < Units; j++) z[q] += weight[u][q][InputsX+j] * h[j];
          end
          gate_i = clip(z[0] + 32768, 0, 65536);
          gate_f = clip(z[1] + 32768, 0, 65536);
          gate_g = clip(z[2], -16384, 16384);
          gate_o = clip(z[3] + 32768, 0, 65536);

          c[u] = clip(rhe(gate_f * c[u] * 16 + gate_i * gate_g, 20), -2048, 2047);
          h_next[u] = clip(rhe(gate_o * clip(c[u], -1024, 1024), 17), -512, 511);
        end
        h = h_next;
      end

      // head
      head = head_bias * 512;
      for (int j = 0; j < Units; j++) head += head_weight[j] * h[j];
      score = int'(clip(rhe(clip(head + 32768, 0, 65536), 8), 0, 255));
      decision = score >= threshold;
    endfunction

    function void event_words(int crossing, bit [31:0] mask, lul_hit_t hits[32],
                              ref lul_decision_t words[$]);
      int layers[$], drift[$], tot[$], ht[$];
      int high;
      int offset;
      int road_score;
      bit road_decision;
      lul_decision_t word;

      words.delete();
      for (int r = 0; r < Roads; r++) begin
        if (!road_enable[r]) continue;
        layers.delete();
        drift.delete();
        tot.delete();
        ht.delete();
        high = 0;

        for (int l = 0; l < Layers; l++) begin
          if (!mask[l]) continue;
          offset = int'(hits[l].straw) * 16 - (road_base[r] * 16 + road_slope[r] * l);
          if (offset < 0) offset = -offset;
          if (offset > road_half_width[r] * 16) continue;
          layers.push_back(l);
          drift.push_back(int'(hits[l].drift));
          tot.push_back(int'(hits[l].tot));
          ht.push_back(int'(hits[l].ht));
          high += int'(hits[l].ht);
        end

        if (layers.size() < ((min_hits > 1) ? min_hits : 1) || high < min_ht) continue;
        score(layers, drift, tot, ht, road_score, road_decision);
        word           = '0;
        word.crossing  = crossing[CrossingWidth-1:0];
        word.road      = RoadWidth'(r);
        word.hit_count = CountWidth'(layers.size());
        word.score     = ScoreWidth'(road_score);
        word.decision  = road_decision;
        words.push_back(with_parity(word));
      end
    endfunction

  endclass

  // ==========================================================================
  // Hit alignment
  // ==========================================================================

  // A call to cycle() stands for one clock period. The crossing counter and
  // closed pointer used for its close and its hits are the values held during
  // that period, before the rising edge that samples the inputs. An event is
  // reported in the cycle of its close, so the block's own event comes later
  // and is matched by crossing.
  //
  // The counter advances at the end of every second cycle. A bunch reset
  // makes it 0 for the two cycles after the reset cycle, so it reads 1 from
  // the third. new() stands for the first cycle out of reset, and the counter
  // reads 0 in it and the next one.
  //
  // An out-of-phase bunch reset closes nothing in its cycle, normally or by
  // the lap rule. The hits of that cycle are judged against P, and the reset
  // then flushes what the buffers hold at the end of the cycle, a hit stored
  // in that cycle included, and counts each of them in FLUSH alone. An
  // in-phase reset leaves the close of its cycle alone.
  //
  // hold stands for a road builder that cannot take an event. While it is
  // set no crossing closes normally, and the lap rule closes N without an
  // event once d(N, counter) reaches ORBIT - 8.
  //
  // Hits are judged and buffered while ENABLE is 0, and only the events are
  // discarded. A hit is out of order when its distance from P' is not larger
  // than that of the newest buffered hit. A crossing of ORBIT or more is late.
  //
  // At a close, every buffered hit outside (N, counter] is discarded, not only
  // the oldest. This cannot happen while the road builder always takes the
  // event. Overflow cannot happen either, because a layer buffers at most
  // WINDOW crossings then.

  class lul_align_model;

    int orbit;
    int window;
    int min_hits;
    bit enable;

    bit hold;

    int counter;
    bit second;   // the counter advances at the end of this cycle
    int closed;
    bit loss_pending;
    lul_hit_t buffer[Layers][$];

    bit         event_closed;
    bit         event_valid;
    int         event_crossing;
    bit  [31:0] event_mask;
    lul_hit_t   event_hits[Layers];
    bit  [31:0] drop_late;
    bit  [31:0] drop_order;
    bit  [31:0] drop_overflow;
    bit  [31:0] drop_discard;
    bit  [31:0] drop_flush;
    int         discard_count[Layers];
    int         flush_count[Layers];
    bit         loss;
    bit         lapped;

    int late_total;
    int order_total;
    int overflow_total;
    int discard_total;
    int flush_total;
    int lapped_total;
    int layer_total[Layers];

    localparam int LapDistance = 8;

    function new(int orbit = 3564, int window = 1);
      this.orbit   = orbit;
      this.window  = window;
      min_hits     = 8;
      enable       = 1'b0;
      hold         = 1'b0;
      counter      = 0;
      second       = 1'b0;
      closed       = orbit - 1;
      loss_pending = 1'b0;
      foreach (buffer[l]) buffer[l].delete();
      clear_outputs();
      clear_counts();
    endfunction

    function void set_enable(bit enable);
      this.enable = enable;
    endfunction

    function void set_window(int window);
      this.window = window;
    endfunction

    // Restart the counter as a bunch reset would, because the old value can
    // lie outside the new orbit. The flushed hits are neither counted nor
    // reported as a loss.
    function void set_orbit(int orbit);
      this.orbit = orbit;
      foreach (buffer[l]) buffer[l].delete();
      counter      = 0;
      second       = 1'b0;
      closed       = orbit - 1;
    endfunction

    function void clear_counts();
      late_total     = 0;
      order_total    = 0;
      overflow_total = 0;
      discard_total  = 0;
      flush_total    = 0;
      lapped_total   = 0;
      foreach (layer_total[l]) layer_total[l] = 0;
    endfunction

    function int distance(int from, int to);
      int d = (to - from) % orbit;
      return (d < 0) ? d + orbit : d;
    endfunction

    protected function void clear_outputs();
      event_closed   = 1'b0;
      event_valid    = 1'b0;
      event_crossing = 0;
      event_mask     = '0;
      drop_late      = '0;
      drop_order     = '0;
      drop_overflow  = '0;
      drop_discard   = '0;
      drop_flush     = '0;
      loss           = 1'b0;
      lapped         = 1'b0;
      foreach (event_hits[l]) begin
        event_hits[l]    = '0;
        discard_count[l] = 0;
        flush_count[l]   = 0;
      end
    endfunction

    function void cycle(bit bunch_reset, bit [31:0] valid, lul_hit_t hits[32]);
      int next;
      int span;
      int crossing;
      int offset;
      bit flush;

      clear_outputs();
      loss = loss_pending;
      loss_pending = 1'b0;
      flush = bunch_reset && counter != orbit - 1;

      // close
      next = (closed + 1) % orbit;
      if (!flush && !hold && distance(next, counter) >= window) begin
        event_closed   = 1'b1;
        event_crossing = next;
        for (int l = 0; l < Layers; l++) begin
          if (buffer[l].size() > 0 && int'(buffer[l][0].crossing) == next) begin
            event_hits[l] = buffer[l].pop_front();
            event_mask[l] = 1'b1;
          end
          for (int e = buffer[l].size() - 1; e >= 0; e--) begin
            offset = distance(next, int'(buffer[l][e].crossing));
            if (offset >= 1 && offset <= distance(next, counter)) continue;
            buffer[l].delete(e);
            drop_discard[l] = 1'b1;
            discard_count[l]++;
          end
        end
        closed = next;
        event_valid = enable && $countones(event_mask) >= ((min_hits > 1) ? min_hits : 1);
      end else if (!flush && distance(next, counter) >= orbit - LapDistance) begin
        // lapped close, one head per layer
        for (int l = 0; l < Layers; l++) begin
          if (buffer[l].size() == 0) continue;
          offset = distance(next, int'(buffer[l][0].crossing));
          if (offset >= 1 && offset <= distance(next, counter)) continue;
          void'(buffer[l].pop_front());
          drop_discard[l] = 1'b1;
          discard_count[l]++;
        end
        closed = next;
        lapped = 1'b1;
      end

      // acceptance against P'
      span = distance(closed, counter);
      for (int l = 0; l < Layers; l++) begin
        if (!valid[l]) continue;
        crossing = int'(hits[l].crossing);
        offset   = distance(closed, crossing);
        if (crossing >= orbit || offset < 1 || offset > span) drop_late[l] = 1'b1;
        else if (buffer[l].size() > 0 && offset <= distance(closed, int'(buffer[l][$].crossing)))
          drop_order[l] = 1'b1;
        else if (buffer[l].size() >= BufferDepth) drop_overflow[l] = 1'b1;
        else buffer[l].push_back(hits[l]);
      end

      // bunch reset and counter
      if (bunch_reset) begin
        if (flush) begin
          for (int l = 0; l < Layers; l++) begin
            flush_count[l] = buffer[l].size();
            drop_flush[l]  = flush_count[l] > 0;
            buffer[l].delete();
          end
          closed = orbit - 1;
          if (drop_flush != 0) loss = 1'b1;
        end
        counter = 0;
        second  = 1'b0;
      end else begin
        if (second) counter = (counter + 1) % orbit;
        second = !second;
      end

      // totals
      late_total     += $countones(drop_late);
      order_total    += $countones(drop_order);
      overflow_total += $countones(drop_overflow);
      lapped_total   += int'(lapped);
      for (int l = 0; l < Layers; l++) begin
        discard_total  += discard_count[l];
        flush_total    += flush_count[l];
        layer_total[l] += int'(drop_late[l]) + int'(drop_order[l]) + int'(drop_overflow[l])
            + discard_count[l] + flush_count[l];
      end
      if ((drop_late | drop_order | drop_overflow | drop_discard | drop_flush) != 0) loss = 1'b1;
    endfunction

  endclass

  // ==========================================================================
  // Track generator
  // ==========================================================================

  class lul_track_gen;

    // percentages
    int efficiency  = 90;
    int full_length = 75;
    int noise       = 4;
    int ht_pion     = 4;
    int ht_electron = 20;

    // last layer of a short track, lowest
    int shortest = 12;

    // tot = offset + slope x chord + sigma x gauss, chord from the drift time
    real tot_offset_pion     = 10.0;
    real tot_slope_pion      = 22.0;
    real tot_offset_electron = 13.0;
    real tot_slope_electron  = 24.0;
    real tot_sigma           = 7.0;

    bit [31:0] track_layers;
    int unsigned state;

    function new(int unsigned seed);
      state = seed;
    endfunction

    static function int floor_div16(int value);
      return (value >= 0) ? value / 16 : -((15 - value) / 16);
    endfunction

    function bit percent(int chance);
      return $urandom_range(99) < chance;
    endfunction

    // Irwin-Hall sum of 12 uniforms, unit variance
    function real gauss();
      real sum = 0.0;
      repeat (12) sum += real'($urandom_range(65535)) / 65536.0;
      return sum - 6.0;
    endfunction

    function void crossing(int base, int slope, int half_width, bit electron,
                           int crossing_number,
                           output bit [31:0] valid, output lul_hit_t hits[32]);
      int last_layer;
      int center;
      int first;
      int last;
      int width;
      int drift;
      int tot;
      int straw;
      real chord;
      real mean;

      // Reseed the calling process from the own state on every call, so the
      // tracks depend on the seed only and not on other $urandom users.
      process::self().srandom(state);

      base       = base & 'hFF;
      slope      = int'(byte'(slope));
      half_width = half_width & 'hF;
      last_layer = percent(full_length) ? Layers - 1 : int'($urandom_range(Layers - 2, shortest));
      valid        = '0;
      track_layers = '0;

      for (int l = 0; l < Layers; l++) begin
        hits[l] = '0;
        hits[l].crossing = CrossingWidth'(crossing_number);

        // straws of the road at this layer
        center = base * 16 + slope * l;
        first  = -floor_div16(half_width * 16 - center);
        last   = floor_div16(center + half_width * 16);
        if (first < 0) first = 0;
        if (last > 255) last = 255;
        width = (last >= first) ? last - first + 1 : 0;

        if (l <= last_layer && width > 0 && percent(efficiency)) begin
          drift = int'($urandom_range(31));
          chord = $sqrt(1.0 - ((drift + 0.5) / 32.0) * ((drift + 0.5) / 32.0));
          mean  = electron ? tot_offset_electron + tot_slope_electron * chord
                           : tot_offset_pion + tot_slope_pion * chord;
          tot   = int'(lul_model::clip(longint'($rtoi(mean + tot_sigma * gauss() + 64.5)) - 64, 0,
                                       63));
          hits[l].straw = StrawWidth'(first + int'($urandom_range(width - 1)));
          hits[l].drift = DriftWidth'(drift);
          hits[l].tot   = TotWidth'(tot);
          hits[l].ht    = percent(electron ? ht_electron : ht_pion);
          valid[l]        = 1'b1;
          track_layers[l] = 1'b1;
        end else if (width < 256 && percent(noise)) begin
          straw = int'($urandom_range(255 - width));
          if (width > 0 && straw >= first) straw += width;
          hits[l].straw = StrawWidth'(straw);
          hits[l].drift = DriftWidth'($urandom_range(31));
          hits[l].tot   = TotWidth'($urandom_range(63));
          hits[l].ht    = percent(ht_pion);
          valid[l]      = 1'b1;
        end
      end
      state = $urandom;
    endfunction

  endclass

endpackage

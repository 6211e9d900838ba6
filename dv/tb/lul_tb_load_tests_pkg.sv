// ============================================================================
// lul_tb_load_tests_pkg.sv : load back-door tests and a FIFO double upset
// ============================================================================

package lul_tb_load_tests_pkg;

  import lul_pkg::*;
  import lul_model_pkg::*;
  import lul_tb_pkg::*;
  import lul_tb_tests_pkg::*;
  import lul_tb_fault_tests_pkg::*;

  // ==========================================================================
  // backdoor_load_equal
  // ==========================================================================

  // Two images and a road table go in by the front door, the end state is
  // read by the hooks, the block is reset, the same goes in by the back door
  // and every item read back must be equal. Then a few roads run on the
  // block loaded by the back door.
  class test_backdoor_load_equal extends lul_test;
    localparam int TableRoads = 12;

    byte unsigned other[ParamBytes];
    int           road_base [TableRoads];
    int           road_slope[TableRoads];
    int           road_width[TableRoads];
    bit           road_on   [TableRoads];

    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      lul_load_state_t front;
      lul_load_state_t back;
      byte unsigned    front_image[2][ParamBytes];
      bit              front_active;
      longint          at;

      if (lul_backdoor::hook == null) begin
        lul_log::error("no back door in this build");
        return;
      end

      // a second image and a table with a disabled entry and a rewritten one
      foreach (other[a]) other[a] = weights[a] ^ 8'($urandom_range(255) & 8'h11);
      foreach (road_base[r]) begin
        road_base[r]  = int'($urandom_range(230, 20));
        road_slope[r] = int'($urandom_range(60)) - 30;
        road_width[r] = int'($urandom_range(3, 1));
        road_on[r]    = r != 4;
      end

      env.front_door = 1'b1;
      load_all();
      lul_backdoor::hook.peek(front);
      front_image  = env.bank_image;
      front_active = env.active_bank;
      lul_log::check(env.backdoor_loads == 0 && env.backdoor_roads == 0,
                     "the front-door pass used the back door");
      check_image(front, front_active, weights);
      check_image(front, !front_active, other);

      env.apply_reset();
      env.front_door = 1'b0;
      load_all();
      lul_backdoor::hook.peek(back);
      lul_log::check(env.backdoor_loads == 2 && env.backdoor_roads == TableRoads + 2, $sformatf(
                     "back door used for %0d loads and %0d road writes, expected 2 and %0d",
                     env.backdoor_loads, env.backdoor_roads, TableRoads + 2));
      compare(front, back);
      lul_log::check(env.active_bank == front_active && env.bank_valid,
                     "model: active bank or valid bit differ between the doors");
      foreach (front_image[k, a])
        lul_log::check(env.bank_image[k][a] == front_image[k][a], $sformatf(
                       "model: byte %0d of bank %0d differs between the doors", a, k));

      // roads on the block loaded by the back door
      env.set_enable(1'b1);
      for (int r = 0; r < TableRoads; r++) begin
        if (!road_on[r]) continue;
        send_road(r, (r % 3 == 0) ? 32 : 10 + r, 3, r % 2, at);
        env.drain();
      end
      lul_log::check(env.sb.words.size() > 0, "no word from the roads");
      finish_checks();
    endtask

    // the same settings, two images and the table, by whichever door is set
    task automatic load_all();
      env.check_identity();
      env.configure(threshold, 8, 0, 1);
      env.sync_counter();
      env.install_params(other);
      env.install_params(weights);
      foreach (road_base[r])
        env.write_road(r, road_base[r], road_slope[r], road_width[r], road_on[r]);
      env.write_road(7, 0, 0, 0, 1'b0);
      env.write_road(7, road_base[7], road_slope[7], road_width[7], road_on[7]);
      env.wait_cycles(16);
    endtask

    // the bank holds the code words of the image
    function void check_image(lul_load_state_t s, bit bank, byte unsigned image[ParamBytes]);
      for (int w = 0; w < BankWords; w++) begin
        logic [DataBits-1:0] data;
        for (int k = 0; k < DataBits / 8; k++) data[8*k+:8] = image[DataBits/8*w+k];
        lul_log::check(s.bank[bank][w] === param_code(data), $sformatf(
                       "front door: bank %0d word %0d holds %h, the code of the image is %h",
                       bank, w, s.bank[bank][w], param_code(data)));
      end
    endfunction

    static function logic [7:0] vote8(logic [7:0] a, logic [7:0] b, logic [7:0] c);
      return (a & b) | (a & c) | (b & c);
    endfunction

    function void compare(lul_load_state_t f, lul_load_state_t b);
      int items = 0;
      int differ = 0;

      for (int k = 0; k < 2; k++)
        for (int w = 0; w < BankWords; w++)
          item($sformatf("bank %0d word %0d", k, w), f.bank[k][w], b.bank[k][w], items, differ);
      for (int c = 0; c < 3; c++) begin
        item($sformatf("check state copy %0d", c), f.check[c], b.check[c], items, differ);
        item($sformatf("bank pointer copy %0d", c), f.bank_state[c], b.bank_state[c], items, differ);
      end
      item("voted check state", vote8(f.check[0], f.check[1], f.check[2]),
           vote8(b.check[0], b.check[1], b.check[2]), items, differ);
      item("voted bank pointer and valid",
           vote8(f.bank_state[0], f.bank_state[1], f.bank_state[2]),
           vote8(b.bank_state[0], b.bank_state[1], b.bank_state[2]), items, differ);
      item("expected CRC", f.crc_expected, b.crc_expected, items, differ);
      item("CRC of the check", f.crc, b.crc, items, differ);
      item("double error of the check", f.check_double, b.check_double, items, differ);
      for (int c = 0; c < 3; c++) begin
        item($sformatf("CRC register copy %0d", c), f.reg_crc[c], b.reg_crc[c], items, differ);
        item($sformatf("CRC register parity copy %0d", c), f.reg_crc_parity[c],
             b.reg_crc_parity[c], items, differ);
      end
      item("CRC register staged byte", f.reg_crc_stage, b.reg_crc_stage, items, differ);
      item("STATUS", f.status, b.status, items, differ);
      foreach (f.counter[i])
        item($sformatf("counter %0d", i), f.counter[i], b.counter[i], items, differ);
      foreach (f.road[r, c])
        item($sformatf("road entry %0d copy %0d", r, c), f.road[r][c], b.road[r][c], items, differ);
      lul_log::note($sformatf("%0d items compared, %0d differ", items, differ));
    endfunction

    function void item(string name, logic [1023:0] f, logic [1023:0] b, ref int items,
                       ref int differ);
      items++;
      if (f === b) return;
      differ++;
      lul_log::error($sformatf("%s: front door %0h, back door %0h", name, f, b));
    endfunction
  endclass

  // ==========================================================================
  // random_traffic_front
  // ==========================================================================

  // random_traffic with its parameters and roads by the front door, one seed
  // per build, so that a random test still loads over I2C
  class test_random_traffic_front extends test_random_traffic;
    function new(lul_env env);
      super.new(env);
      env.front_door = 1'b1;
    endfunction
  endclass

  // ==========================================================================
  // upset_fifo_entry_double
  // ==========================================================================

  // Two bits of a hit stored behind the head of layer FaultLayer are upset,
  // a crossing bit and a straw bit, so its SECDED word has a double-bit
  // error where it is read. The hit is discarded, counted in FIFO_ECC and
  // DROP_L and reported by the loss flag (interface 4.5). Its crossing is
  // scored without it.
  class test_upset_fifo_entry_double extends lul_buffer_test;
    function new(lul_env env);
      super.new(env);
    endfunction

    task automatic body();
      int           crossing;
      longint       first_close;
      longint       second_close;
      lul_hit_t     hit;
      longint       at;
      int unsigned  ecc;
      int unsigned  corrected;
      lul_event_exp e;

      start_up(4);
      env.expect_count("FIFO_ECC", 1, 1);
      two_crossings(crossing, hit, at);
      first_close  = close_of((crossing + env.orbit - 2) % env.orbit);
      second_close = close_of(crossing);
      arm(0, FtFifoEntry, FmMatch, 0, 0, 20 + 3, 12 + 2, longint'(hit));
      wait_applied(0, 40, "FIFO entry");
      disarm(0);

      // the model learns the loss and scores the crossing without the hit
      env.wait_until(second_close + 2);
      e = without_hit(crossing);
      env.align.layer_total[FaultLayer]++;
      env.sb.note_loss(first_close + 1, 1'b1);
      env.drain(3000);
      lul_log::check(e != null && e.outcomes[$].unseen() == 0,
                     "no word of the crossing without its discarded hit");
      env.read_counter(RegFifoEcc, ecc);
      env.read_counter(RegFifoCorrected, corrected);
      lul_log::note($sformatf("FIFO_ECC %0d, FIFO_CORRECTED %0d after a double-bit upset", ecc,
                              corrected));
      one_road(road_b);
      finish_checks();
    endtask

    // cycle in which the model closes a crossing
    function longint close_of(int crossing);
      return env.cycle_of((crossing + env.window) % env.orbit);
    endfunction

    // the expected event of the crossing, its outcomes replaced by the one
    // without the hit of FaultLayer
    function lul_event_exp without_hit(int crossing);
      foreach (env.sb.pending[i]) begin
        lul_event_exp e = env.sb.pending[i];
        lul_event_exp without;
        if (e.crossing != crossing) continue;
        without             = new();
        without.crossing    = e.crossing;
        without.mask        = e.mask & ~(32'h1 << FaultLayer);
        without.hits        = e.hits;
        without.close_cycle = e.close_cycle;
        foreach (e.outcomes[o]) e.outcomes[o].alive = 1'b0;
        e.outcomes.push_back(env.make_outcome(without, env.view, 1'b0));
        return e;
      end
      lul_log::error($sformatf("testbench: no expected event of crossing %0d", crossing));
      return null;
    endfunction
  endclass

  // ==========================================================================
  // Factory
  // ==========================================================================

  class lul_load_test_factory;
    static function lul_test create(string name, lul_env env);
      test_backdoor_load_equal  backdoor_load_equal;
      test_random_traffic_front random_traffic_front;
      test_upset_fifo_entry_double upset_fifo_entry_double;
      case (name)
        "backdoor_load_equal": begin
          backdoor_load_equal = new(env);
          return backdoor_load_equal;
        end
        "random_traffic_front": begin
          random_traffic_front = new(env);
          return random_traffic_front;
        end
        "upset_fifo_entry_double": begin
          upset_fifo_entry_double = new(env);
          return upset_fifo_entry_double;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage

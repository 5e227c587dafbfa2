// =============================================================================
// ppr_top_tests_pkg.sv : top-level tests
// =============================================================================
package ppr_top_tests_pkg;
  import ppr_pkg::*;
  import ppr_tb_pkg::*;

  `include "ppr_test_base.svh"
  `include "ppr_test_directed.svh"
  `include "ppr_test_reset.svh"
  `include "ppr_test_flow.svh"
  `include "ppr_test_bond.svh"
  `include "ppr_test_tap.svh"
  `include "ppr_test_capture.svh"
  `include "ppr_test_raw.svh"
  `include "ppr_test_tap_reset.svh"
  `include "ppr_test_status_sat.svh"
  `include "ppr_test_flow_rules.svh"
  `include "ppr_test_link_words.svh"
  `include "ppr_test_overlength.svh"
  `include "ppr_test_random.svh"
  `include "ppr_test_sample.svh"
  `include "ppr_test_scan_kinds.svh"
  `include "ppr_test_defects.svh"
  `include "ppr_test_fill_cut.svh"
  `include "ppr_test_lost_start.svh"
  `include "ppr_test_xoff_wait.svh"

  // ---------------------------------------------------------------------------
  // Test selection by name
  // ---------------------------------------------------------------------------
  class ppr_test_list;
    static function ppr_test create(string name);
      ppr_test_one_lane_e2e          one_lane_e2e;
      ppr_test_interleave_examples   interleave_examples;
      ppr_test_crc_last_frame        crc_last_frame;
      ppr_test_target_one_word       target_one_word;
      ppr_test_xoff_mid_packet       xoff_mid_packet;
      ppr_test_xoff_level            xoff_level;
      ppr_test_forward_latency       forward_latency;
      ppr_test_reset_core            reset_core;
      ppr_test_reset_lane            reset_lane;
      ppr_test_reset_tck             reset_tck;
      ppr_test_random_traffic        random_traffic;
      ppr_test_lost_start            lost_start;
      ppr_test_lost_lock_x1          lost_lock_x1;
      ppr_test_align_loss_idle       align_loss_idle;
      ppr_test_raw_deselected        raw_deselected;
      ppr_test_back_to_back          back_to_back;
      ppr_test_target_rule_broken    target_rule_broken;
      ppr_test_capture_timeout       capture_timeout;
      ppr_test_capture_many_tiles    capture_many_tiles;
      ppr_test_capture_stopped_clock capture_stopped_clock;
      ppr_test_capture_func_reset    capture_func_reset;
      ppr_test_capture_trains        capture_trains;
      ppr_test_bcast_compare         bcast_compare;
      ppr_test_lean_capture          lean_capture;
      ppr_test_scan_duty_csu         scan_duty_csu;
      ppr_test_hold_deselected       hold_deselected;
      ppr_test_scan_duty             scan_duty;
      ppr_test_scan_no_stall         scan_no_stall;
      ppr_test_bond_lane_repeat      bond_lane_repeat;
      ppr_test_bond_skew_past        bond_skew_past;
      ppr_test_bond_idle_damage      bond_idle_damage;
      ppr_test_bond_idle_deletion    bond_idle_deletion;
      ppr_test_bond_lock_loss        bond_lock_loss;
      ppr_test_bond_lane_reset       bond_lane_reset;
      ppr_test_openocd_walk          openocd_walk;
      ppr_test_status_overflow       status_overflow;
      ppr_test_bridge_reset_tms      bridge_reset_tms;
      ppr_test_status_timeout        status_timeout;
      ppr_test_reg_bridge            reg_bridge;
      ppr_test_write_tck_stopped     write_tck_stopped;
      ppr_test_status_counters       status_counters;
      ppr_test_framing_errors        framing_errors;
      ppr_test_layout_sweep          layout_sweep;
      ppr_test_tap_trst              tap_trst;
      ppr_test_tap_after_reset       tap_after_reset;
      ppr_test_tap_idcode            tap_idcode;
      ppr_test_tap_walk              tap_walk;
      ppr_test_reg_pin               reg_pin;
      ppr_test_reg_same_cycle        reg_same_cycle;
      ppr_test_reg_scan_in_flight    reg_scan_in_flight;
      ppr_test_interleave_regs       interleave_regs;
      ppr_test_raw_loop              raw_loop;
      ppr_test_trst_bonded           trst_bonded;
      ppr_test_raw_trst_mid          raw_trst_mid;
      ppr_test_status_saturation     status_saturation;
      ppr_test_deselect_no_xoff      deselect_no_xoff;
      ppr_test_idle_gap_ring         idle_gap_ring;
      ppr_test_idle_rate             idle_rate;
      ppr_test_deselect_flow         deselect_flow;
      ppr_test_forward_overlength    forward_overlength;
      ppr_test_sample_edge           sample_edge;
      ppr_test_bridge_moves          bridge_moves;
      ppr_test_scan_kinds            scan_kinds;
      ppr_test_forward_fill_cut      forward_fill_cut;

      case (name)
        "one_lane_e2e": begin
          one_lane_e2e = new(name);
          return one_lane_e2e;
        end
        "interleave_examples": begin
          interleave_examples = new(name);
          return interleave_examples;
        end
        "crc_last_frame": begin
          crc_last_frame = new(name);
          return crc_last_frame;
        end
        "target_two_packets_one_word": begin
          target_one_word = new(name);
          return target_one_word;
        end
        "xoff_mid_packet": begin
          xoff_mid_packet = new(name);
          return xoff_mid_packet;
        end
        "xoff_level_single", "xoff_level_ring": begin
          xoff_level = new(name);
          return xoff_level;
        end
        "forward_latency": begin
          forward_latency = new(name);
          return forward_latency;
        end
        "reset_core": begin
          reset_core = new(name);
          return reset_core;
        end
        "reset_lane": begin
          reset_lane = new(name);
          return reset_lane;
        end
        "reset_tck": begin
          reset_tck = new(name);
          return reset_tck;
        end
        "random_traffic": begin
          random_traffic = new(name);
          return random_traffic;
        end
        "back_to_back": begin
          back_to_back = new(name);
          return back_to_back;
        end
        "target_rule_broken": begin
          target_rule_broken = new(name);
          return target_rule_broken;
        end
        "capture_timeout": begin
          capture_timeout = new(name);
          return capture_timeout;
        end
        "capture_many_tiles": begin
          capture_many_tiles = new(name);
          return capture_many_tiles;
        end
        "capture_stopped_clock": begin
          capture_stopped_clock = new(name);
          return capture_stopped_clock;
        end
        "capture_func_reset": begin
          capture_func_reset = new(name);
          return capture_func_reset;
        end
        "capture_trains": begin
          capture_trains = new(name);
          return capture_trains;
        end
        "bcast_compare": begin
          bcast_compare = new(name);
          return bcast_compare;
        end
        "lean_capture": begin
          lean_capture = new(name);
          return lean_capture;
        end
        "scan_duty_csu": begin
          scan_duty_csu = new(name);
          return scan_duty_csu;
        end
        "hold_deselected": begin
          hold_deselected = new(name);
          return hold_deselected;
        end
        "scan_duty": begin
          scan_duty = new(name);
          return scan_duty;
        end
        "scan_no_stall": begin
          scan_no_stall = new(name);
          return scan_no_stall;
        end
        "bond_lane_repeat": begin
          bond_lane_repeat = new(name);
          return bond_lane_repeat;
        end
        "bond_skew_past": begin
          bond_skew_past = new(name);
          return bond_skew_past;
        end
        "bond_idle_damage": begin
          bond_idle_damage = new(name);
          return bond_idle_damage;
        end
        "bond_idle_deletion": begin
          bond_idle_deletion = new(name);
          return bond_idle_deletion;
        end
        "bond_lock_loss": begin
          bond_lock_loss = new(name);
          return bond_lock_loss;
        end
        "bond_lane_reset": begin
          bond_lane_reset = new(name);
          return bond_lane_reset;
        end
        "openocd_walk": begin
          openocd_walk = new(name);
          return openocd_walk;
        end
        "tap_idcode": begin
          tap_idcode = new(name);
          return tap_idcode;
        end
        "tap_walk": begin
          tap_walk = new(name);
          return tap_walk;
        end
        "reg_pin": begin
          reg_pin = new(name);
          return reg_pin;
        end
        "reg_same_cycle": begin
          reg_same_cycle = new(name);
          return reg_same_cycle;
        end
        "reg_scan_in_flight": begin
          reg_scan_in_flight = new(name);
          return reg_scan_in_flight;
        end
        "interleave_regs": begin
          interleave_regs = new(name);
          return interleave_regs;
        end
        "tap_trst": begin
          tap_trst = new(name);
          return tap_trst;
        end
        "tap_after_reset": begin
          tap_after_reset = new(name);
          return tap_after_reset;
        end
        "status_counters": begin
          status_counters = new(name);
          return status_counters;
        end
        "write_tck_stopped": begin
          write_tck_stopped = new(name);
          return write_tck_stopped;
        end
        "reg_bridge": begin
          reg_bridge = new(name);
          return reg_bridge;
        end
        "layout_sweep": begin
          layout_sweep = new(name);
          return layout_sweep;
        end
        "framing_errors": begin
          framing_errors = new(name);
          return framing_errors;
        end
        "status_timeout": begin
          status_timeout = new(name);
          return status_timeout;
        end
        "bridge_reset_tms": begin
          bridge_reset_tms = new(name);
          return bridge_reset_tms;
        end
        "status_overflow": begin
          status_overflow = new(name);
          return status_overflow;
        end
        "raw_count", "raw_clear", "raw_trst": begin
          raw_loop = new(name);
          return raw_loop;
        end
        "trst_pin_bonded", "trst_packet_bonded": begin
          trst_bonded = new(name);
          return trst_bonded;
        end
        "raw_trst_mid": begin
          raw_trst_mid = new(name);
          return raw_trst_mid;
        end
        "status_align_saturation", "status_overflow_saturation": begin
          status_saturation = new(name);
          return status_saturation;
        end
        "deselect_no_xoff": begin
          deselect_no_xoff = new(name);
          return deselect_no_xoff;
        end
        "idle_gap_ring": begin
          idle_gap_ring = new(name);
          return idle_gap_ring;
        end
        "idle_rate": begin
          idle_rate = new(name);
          return idle_rate;
        end
        "deselect_flow": begin
          deselect_flow = new(name);
          return deselect_flow;
        end
        "forward_overlength": begin
          forward_overlength = new(name);
          return forward_overlength;
        end
        "sample_edge": begin
          sample_edge = new(name);
          return sample_edge;
        end
        "bridge_moves": begin
          bridge_moves = new(name);
          return bridge_moves;
        end
        "scan_kinds": begin
          scan_kinds = new(name);
          return scan_kinds;
        end
        "lost_start": begin
          lost_start = new(name);
          return lost_start;
        end
        "lost_lock_x1": begin
          lost_lock_x1 = new(name);
          return lost_lock_x1;
        end
        "align_loss_idle": begin
          align_loss_idle = new(name);
          return align_loss_idle;
        end
        "raw_deselected": begin
          raw_deselected = new(name);
          return raw_deselected;
        end
        "forward_fill_cut": begin
          forward_fill_cut = new(name);
          return forward_fill_cut;
        end
        default: begin
          ppr_test test = ppr_defect_test(name);
          return test != null ? test : ppr_xoff_wait_test(name);
        end
      endcase
    endfunction
  endclass

endpackage

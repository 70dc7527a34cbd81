// =============================================================================
// eu_tests_pkg.sv : top-level tests selected by name
// =============================================================================

// Constructor arguments take the names of the fields they set, and cycle counts mix
// int and longint freely
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package eu_tests_pkg;
  import eu_model_pkg::*;
  import eu_env_pkg::*;

  `include "eu_test_base.svh"
  `include "eu_test_basic.svh"
  `include "eu_test_ladder.svh"
  `include "eu_test_records.svh"
  `include "eu_test_system.svh"
  `include "eu_test_throughput_bimodal.svh"
  `include "eu_test_soft.svh"
  `include "eu_test_rec_cache.svh"
  `include "eu_test_backpressure.svh"
  `include "eu_test_rebuild.svh"
  `include "eu_test_patrol.svh"
  `include "eu_test_guard.svh"
  `include "eu_test_gate.svh"
  `include "eu_test_reset_every_rung.svh"
  `include "eu_test_soft_room.svh"
  `include "eu_test_upfront_room.svh"
  `include "eu_test_bf_config.svh"

  function automatic eu_test make_test(string name, eu_env env);
    eu_test_smoke            smoke;
    eu_test_encoder          encoder;
    eu_test_decode           decode;
    eu_test_zero_syndrome    zero_syndrome;
    eu_test_all_zero         all_zero;
    eu_test_parity_errors    parity_errors;
    eu_test_erased           erased;
    eu_test_protocol         protocol;
    eu_test_retry            retry;
    eu_test_deadline         deadline;
    eu_test_deadline_blocked deadline_blocked;
    eu_test_dram_error       dram_error;
    eu_test_record_race      record_race;
    eu_test_bypass_latency   bypass_latency;
    eu_test_throughput       throughput;
    eu_test_throughput_bimodal throughput_bimodal;
    eu_test_table_full       table_full;
    eu_test_die_isolation    die_isolation;
    eu_test_reset            reset;
    eu_test_random           random;
    eu_test_soft             soft_rung;
    eu_test_upfront_soft     upfront_soft;
    eu_test_upfront_sweep    upfront_sweep;
    eu_test_sensing_error    sensing_error;
    eu_test_soft_timing      soft_timing;
    eu_test_soft_rate        soft_rate;
    eu_test_soft_room        soft_room;
    eu_test_upfront_room     upfront_room;
    eu_test_bf_config_start  bf_config_start;
    eu_test_record_wb_wait      record_wb_wait;
    eu_test_record_flush_merge  record_flush_merge;
    eu_test_record_refetch_err  record_refetch_err;
    eu_test_record_p1_hold      record_p1_hold;
    eu_test_record_p2_hold      record_p2_hold;
    eu_test_record_port_order   record_port_order;
    eu_test_record_flush_walk   record_flush_walk;
    eu_test_record_guard        record_guard;
    eu_test_record_wb_error     record_wb_error;
    eu_test_backpressure     backpressure;

    // Rebuild
    eu_test_rebuild_odd            rebuild_odd;
    eu_test_rebuild_even           rebuild_even;
    eu_test_rebuild_second_fail    rebuild_second_fail;
    eu_test_rebuild_erased         rebuild_erased;
    eu_test_rebuild_deadline_reuse rebuild_deadline_reuse;
    eu_test_rebuild_reset          rebuild_reset;
    eu_test_rebuild_member_sensings rebuild_member_sensings;
    eu_test_rebuild_member_ms      rebuild_member_ms;
    eu_test_rebuild_group_write    rebuild_group_write;
    eu_test_reset_every_rung       reset_every_rung;
    eu_test_patrol_preempt   patrol_preempt;
    eu_test_patrol_count     patrol_count;
    eu_test_patrol_skip      patrol_skip;
    eu_test_patrol_threshold patrol_threshold;
    eu_test_deadline_bound   deadline_bound;
    eu_test_patrol_stop      patrol_stop;
    eu_test_patrol_lost      patrol_lost;

    // Guard events and late results
    eu_test_rebuild_guard    rebuild_guard;
    eu_test_rebuild_stale_parity rebuild_stale_parity;
    eu_test_note_lost        note_lost;

    // Short ladder for netlist runs
    eu_test_gate_ladder      gate_ladder;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "encoder": begin
        encoder = new(env);
        return encoder;
      end
      "decode": begin
        decode = new(env);
        return decode;
      end
      "zero_syndrome": begin
        zero_syndrome = new(env);
        return zero_syndrome;
      end
      "all_zero": begin
        all_zero = new(env);
        return all_zero;
      end
      "parity_errors": begin
        parity_errors = new(env);
        return parity_errors;
      end
      "erased": begin
        erased = new(env);
        return erased;
      end
      "protocol": begin
        protocol = new(env);
        return protocol;
      end
      "retry": begin
        retry = new(env);
        return retry;
      end
      "deadline": begin
        deadline = new(env);
        return deadline;
      end
      "deadline_blocked": begin
        deadline_blocked = new(env);
        return deadline_blocked;
      end
      "dram_error": begin
        dram_error = new(env);
        return dram_error;
      end
      "record_race": begin
        record_race = new(env);
        return record_race;
      end
      "bypass_latency": begin
        bypass_latency = new(env);
        return bypass_latency;
      end
      "throughput": begin
        throughput = new(env);
        return throughput;
      end
      "throughput_bimodal": begin
        throughput_bimodal = new(env);
        return throughput_bimodal;
      end
      "table_full": begin
        table_full = new(env);
        return table_full;
      end
      "die_isolation": begin
        die_isolation = new(env);
        return die_isolation;
      end
      "reset": begin
        reset = new(env);
        return reset;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "soft": begin
        soft_rung = new(env);
        return soft_rung;
      end
      "upfront_soft": begin
        upfront_soft = new(env);
        return upfront_soft;
      end
      "upfront_sweep": begin
        upfront_sweep = new(env);
        return upfront_sweep;
      end
      "sensing_error": begin
        sensing_error = new(env);
        return sensing_error;
      end
      "soft_timing": begin
        soft_timing = new(env);
        return soft_timing;
      end
      "soft_rate": begin
        soft_rate = new(env);
        return soft_rate;
      end
      "soft_room": begin
        soft_room = new(env);
        return soft_room;
      end
      "upfront_room": begin
        upfront_room = new(env);
        return upfront_room;
      end
      "bf_config_start": begin
        bf_config_start = new(env);
        return bf_config_start;
      end
      "record_wb_wait": begin
        record_wb_wait = new(env);
        return record_wb_wait;
      end
      "record_flush_merge": begin
        record_flush_merge = new(env);
        return record_flush_merge;
      end
      "record_refetch_err": begin
        record_refetch_err = new(env);
        return record_refetch_err;
      end
      "record_p1_hold": begin
        record_p1_hold = new(env);
        return record_p1_hold;
      end
      "record_p2_hold": begin
        record_p2_hold = new(env);
        return record_p2_hold;
      end
      "record_port_order": begin
        record_port_order = new(env);
        return record_port_order;
      end
      "record_flush_walk": begin
        record_flush_walk = new(env);
        return record_flush_walk;
      end
      "record_guard": begin
        record_guard = new(env);
        return record_guard;
      end
      "record_wb_error": begin
        record_wb_error = new(env);
        return record_wb_error;
      end
      "backpressure": begin
        backpressure = new(env);
        return backpressure;
      end

      // Rebuild
      "rebuild_odd": begin
        rebuild_odd = new(env);
        return rebuild_odd;
      end
      "rebuild_even": begin
        rebuild_even = new(env);
        return rebuild_even;
      end
      "rebuild_second_fail": begin
        rebuild_second_fail = new(env);
        return rebuild_second_fail;
      end
      "rebuild_erased1": begin
        rebuild_erased = new("rebuild_erased1", env, 1);
        return rebuild_erased;
      end
      "rebuild_erased2": begin
        rebuild_erased = new("rebuild_erased2", env, 2);
        return rebuild_erased;
      end
      "rebuild_deadline_reuse": begin
        rebuild_deadline_reuse = new(env);
        return rebuild_deadline_reuse;
      end
      "rebuild_reset": begin
        rebuild_reset = new(env);
        return rebuild_reset;
      end
      "reset_every_rung": begin
        reset_every_rung = new(env);
        return reset_every_rung;
      end
      "rebuild_member_sensings": begin
        rebuild_member_sensings = new(env);
        return rebuild_member_sensings;
      end
      "rebuild_member_ms": begin
        rebuild_member_ms = new(env);
        return rebuild_member_ms;
      end
      "rebuild_group_write": begin
        rebuild_group_write = new(env);
        return rebuild_group_write;
      end
      "patrol_preempt": begin
        patrol_preempt = new(env);
        return patrol_preempt;
      end
      "patrol_count": begin
        patrol_count = new(env);
        return patrol_count;
      end
      "patrol_skip": begin
        patrol_skip = new(env);
        return patrol_skip;
      end
      "patrol_threshold": begin
        patrol_threshold = new(env);
        return patrol_threshold;
      end
      "deadline_bound": begin
        deadline_bound = new(env);
        return deadline_bound;
      end
      "patrol_stop": begin
        patrol_stop = new(env);
        return patrol_stop;
      end
      "patrol_lost": begin
        patrol_lost = new(env);
        return patrol_lost;
      end

      // Guard events and late results
      "rebuild_guard": begin
        rebuild_guard = new(env);
        return rebuild_guard;
      end
      "rebuild_stale_parity": begin
        rebuild_stale_parity = new(env);
        return rebuild_stale_parity;
      end
      "note_lost": begin
        note_lost = new(env);
        return note_lost;
      end

      // Short ladder for netlist runs
      "gate_ladder": begin
        gate_ladder = new(env);
        return gate_ladder;
      end
      default: return null;
    endcase
  endfunction
endpackage

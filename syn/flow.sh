#!/usr/bin/env bash
# OpenROAD flow runner
set -euo pipefail
stage=${1:?usage: flow.sh synth|pnr [output folder]}
out=$(realpath -m "${2:-build/syn}")
units="jd_adc_capture jd_dc_mixer jd_dc_hb1 jd_dc_hb2 jd_dc_mf_8taps jd_phase_demod_1stage
  jd_state_streamer jd_gauge_filter jd_trace_packer jd_time_base jd_pps_servo jd_pulse_scheduler
  jd_control jd_chirp_gen jd_pc_fft_16 jd_pc_ifft_16 jd_pc_ifft_rotate jd_pc_blocks jd_pc_hmem
  jd_pc_product jd_pc_outbuf jd_pc_flags jd_pc_events jd_pc_output jd_pc_fft_rotate_last
  jd_pc_fft_line_512 jd_pc_ifft_line_512"
cores=${NUM_CORES:-4}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp

# Synthesize the whole design, but lay out unit by unit. The downconverter and the pulse
# compressor are laid out as their sub-units, and the reduced layouts are named in config.mk.
case $stage in
  synth) targets="synth"; designs=${JD_DESIGN:-jd_top} ;;
  pnr) targets="synth floorplan place cts route finish"; designs=${JD_DESIGN:-$units} ;;
  *) echo "flow: unknown stage $stage" >&2; exit 1 ;;
esac

# Write the corner report script
mkdir -p "$out"
cat > "$out/jd_timing.tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(JD_ODB) $::env(JD_SDC)
set report $::env(REPORTS_DIR)/jd_timing_$::env(JD_STAGE).txt

# Choose parasitics and clocks for the stage
switch $::env(JD_STAGE) {
  synth {
    # Leave recovery and removal out, because the reset net is not buffered before placement
    set ::sta_recovery_removal_checks_enabled 0
  }
  cts {
    set_propagated_clock [all_clocks]
    estimate_parasitics -placement
  }
  finish {
    set_propagated_clock [all_clocks]
    read_spef $::env(RESULTS_DIR)/6_final.spef
  }
  default {
    error "no timing setup for stage $::env(JD_STAGE)"
  }
}

# Report each corner. The max and min searches also return the recovery and removal checks, so
# these lines skip them and leave them to their own lines below.
set summary {}
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      if {[$path check_role] in {recovery removal}} { continue }
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
        -group_path_count 10000000 -endpoint_path_count 1] {
      if {[$path check_role] in {recovery removal}} { continue }
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    if {$worst eq ""} { error "no $check path at corner $corner" }
    lappend summary [format "%s %-5s worst %9.1f ps  total negative %11.1f ps  failing endpoints %d" \
      $corner $check $worst $total $failing]
  }
}

# Separate the paths inside the design from the port budgets
set internal ""
foreach path [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -path_delay max -scenes WC -group_path_count 1] {
  set internal [get_property $path slack]
}
if {$internal eq ""} {
  lappend summary "WC setup worst register to register: no such path"
} else {
  lappend summary [format "WC setup worst register to register %9.1f ps" $internal]
}

# Time the reset's release at the asynchronous pins on its own. A unit whose netlist has no
# asynchronous set or clear pin has no release to time there: its rst_ni, if synthesis kept it,
# reaches only data pins, which the setup and hold lines above time.
set async_pins [all_registers -async_pins]
foreach corner {WC BC} {
  foreach {check delay} {recovery max removal min} {
    if {!$::sta_recovery_removal_checks_enabled} {
      lappend summary "$corner $check not timed at this stage"
      continue
    }
    if {[llength $async_pins] == 0} {
      lappend summary "$corner $check no asynchronous pins"
      continue
    }
    set worst ""
    foreach path [find_timing_paths -to $async_pins -path_delay $delay -scenes $corner \
        -group_path_count 1] {
      if {[$path check_role] ne $check} { continue }
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
    if {$worst eq ""} {
      lappend summary "$corner $check no such path"
    } else {
      lappend summary [format "%s %-8s worst %9.1f ps" $corner $check $worst]
    }
  }
}

# Count paths from an input straight to an output
set feedthrough [llength [find_timing_paths -from [all_inputs] -to [all_outputs] -group_path_count 100000 \
  -endpoint_path_count 1]]
lappend summary "input to output paths $feedthrough"

set channel [open $report w]
puts $channel "Design $::env(DESIGN_NICKNAME) ($::env(DESIGN_NAME)), stage $::env(JD_STAGE)"
foreach line $summary { puts $channel $line }
close $channel
foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
      -fields {fanout} -digits 1 >> $report
  }
}
report_design_area >> $report
foreach line $summary { puts "timing: $line" }
TCL

# Run one flow target for one design
flow() {
  local design=$1 target=$2
  shift 2
  make --no-print-directory -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" JD_ROOT="$root" DESIGN_NICKNAME="$design" \
    WORK_HOME="$out/$design" NUM_CORES="$cores" "$@" "$target"
}

# Time one stage at both corners
corners() {
  local design=$1 name=$2 odb=$3 sdc=$4
  echo "== flow: $design $name timing at WC and BC"
  JD_STAGE=$name JD_ODB=$odb JD_SDC=$sdc flow "$design" run \
    RUN_SCRIPT="$out/jd_timing.tcl" RUN_LOG_NAME_STEM="jd_timing_$name"
  local report="$out/$design/reports/asap7/$design/base/jd_timing_$name.txt"
  if [ ! -s "$report" ]; then
    echo "== flow: $design $name timing report missing" >&2
    exit 1
  fi
}

# Leave the output folder out of the source version when it lies inside the tree and holds no
# tracked file
status_paths=(.)
inside=$(realpath -m --relative-to="$root" "$out")
case $inside in
  .|..|../*) ;;
  *)
    if [ -z "$(git -C "$root" ls-files -- ":(literal)$inside" 2>/dev/null)" ]; then
      status_paths+=(":(exclude,literal)$inside")
    fi
    ;;
esac

# Run each design through the stages. A layout that fails goes on to the next design, and the
# layout run fails at the end when any design failed or its summary row misses a check.
failed=""
run_design() {
  local design=$1
  for target in $targets; do
    echo "== flow: $design $target"
    flow "$design" "$target"
    case $target in
      synth) corners "$design" synth 1_synth.odb 1_synth.sdc ;;
      cts) corners "$design" cts 4_cts.odb 4_cts.sdc ;;
      finish) corners "$design" finish 6_final.odb 6_final.sdc ;;
    esac
  done
}
for design in $designs; do
  # Note the source version, because a layout outlives many commits
  mkdir -p "$out/$design"
  {
    git -C "$root" rev-parse HEAD 2>/dev/null || echo "not a git checkout"
    git -C "$root" status --porcelain -- "${status_paths[@]}" 2>/dev/null || true
  } > "$out/$design/source_version.txt"

  if [ "$stage" = synth ]; then
    run_design "$design"
  else
    # Run the design outside any condition, because errexit is ignored in a tested subshell
    set +e
    (set -e; run_design "$design")
    result=$?
    set -e
    if [ "$result" -ne 0 ]; then
      echo "== flow: $design stopped with an error" >&2
      failed="$failed $design"
      continue
    fi
  fi
  echo "== flow: $design reports in $out/$design/reports/asap7/$design/base"
done

# Check every layout of this run against the requirements: every net routed, no DRC violation, no
# negative setup, hold, recovery or removal slack at either corner
if [ "$stage" = pnr ]; then
  status=0
  python3 "$root/syn/pnr_summary.py" "$out" $designs || status=$?
  if [ -n "$failed" ]; then
    echo "== flow: the flow stopped with an error for$failed" >&2
    exit 1
  fi
  exit $status
fi

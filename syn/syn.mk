# Synthesis and pre-layout timing

ROOT       ?= $(abspath .)
BUILD_DIR  ?= $(ROOT)/build
FLOW_HOME  ?= /opt/orfs/flow
SYN_BUILD  ?= pf
NUM_CORES  ?= $(shell nproc)
SYN_PATHS  ?= 10

SYN_CORNERS := WC BC

# Run one target of the flow for a build
# Clear the make flags so that variables given to this make do not leak into
# the flow. Set TMPDIR and TERM, because Yosys's abc can hang with a long
# TMPDIR or an unset TERM.
syn_flow = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp TERM=dumb MBO_BUILD=$(1) \
	make --no-print-directory -C $(BUILD_DIR)/syn/$(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD_DIR)/syn/$(1) \
	NUM_CORES=$(NUM_CORES)

# Timing of the mapped netlist at one corner
define SYN_TIMING_TCL
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only, because the resets are not yet buffered
set sta_recovery_removal_checks_enabled 0

# Resize drivers against slew and load limits, as the flow does after floorplan
# Without this step a minimum-size driver on a wide net counts several nanoseconds that placement
# always removes.
repair_design

set corner $::env(CORNERS)
set path_count $::env(SYN_PATHS)

# Report the design
set micron [expr {double([[ord::get_db_block] getDbUnitsPerMicron])}]
set cell_count 0
set cell_area 0.0
set macro_area 0.0
set macros [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
puts "section design"
puts "cells $cell_count"
puts [format "cell_area %.1f" $cell_area]
puts [format "macro_area %.1f" $macro_area]
dict for {name count} $macros {
  puts "macro $name $count"
}

# Report setup
puts "section setup $corner"
report_worst_slack -max -digits 1
report_wns -max -digits 1
report_tns -max -digits 1

puts "section paths $corner"
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format summary -digits 1

puts "section worst $corner"
report_checks -path_delay max -fields {fanout} -digits 1

# Report hold
puts "section hold $corner"
report_worst_slack -min -digits 1
report_tns -min -digits 1
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -format summary -digits 1

puts "section end $corner"
endef

# Reading of the timing reports, shared by the build and unit summaries
define SYN_REPORT_SH
missing=0

# Read one value from a report, or flag it as missing
value() {
  local found
  found=$(awk -v key="$2" 'index($0, key) == 1 { print $NF; exit }' "$1" 2>/dev/null)
  echo "${found:-missing}"
}

# Check that a value was found
need() {
  if [ "$2" = missing ]; then
    echo "synth: $1 missing from the reports"
    missing=1
  fi
}

# Read the design figures of a timing report into cells, cell_area and macro_area
design_figures() {
  local log=$1 subject=$2
  cells=$(value "$log" "cells ")
  cell_area=$(value "$log" "cell_area ")
  macro_area=$(value "$log" "macro_area ")
  need "${subject}cell count" "$cells"
  need "${subject}cell area" "$cell_area"
  need "${subject}macro area" "$macro_area"
}

# Read one corner of a timing report into setup, tns and hold, and its worst paths into a list
# Each line of the list gives the slack, the units at the two ends and the two pins.
corner_figures() {
  local log=$1 corner=$2 paths=$3 list=$4 subject=$5
  setup=$(value "$log" "worst slack max ")
  tns=$(value "$log" "tns max ")
  hold=$(value "$log" "worst slack min ")
  need "${subject}setup slack at $corner" "$setup"
  need "${subject}setup TNS at $corner" "$tns"
  need "${subject}hold slack at $corner" "$hold"
  if ! grep -q "^section end $corner" "$log" 2>/dev/null; then
    echo "synth: ${subject}timing run at $corner did not finish"
    missing=1
  fi
  awk -v corner="$corner" '
    function unit(pin) {
      if (match(pin, /u_nvme[.]u_[A-Za-z0-9_]+/)) {
        return substr(pin, RSTART + 7, RLENGTH - 7)
      }
      return index(pin, "/") ? "top" : "port"
    }
    $0 == "section paths " corner { active = 1; next }
    /^section / { active = 0 }
    active && NF == 5 && $5 ~ /^-?[0-9.]+$/ {
      printf "%s %s %s %s %s\n", $5, unit($1), unit($3), $1, $3
    }
  ' "$log" 2>/dev/null | sort -g | head -n "$paths" > "$list"
  if [ ! -s "$list" ]; then
    echo "synth: ${subject}worst paths at $corner missing from the reports"
    missing=1
  fi
}
endef

# Summary of a whole build
define SYN_SUMMARY_SH
dir=$1
design=$2
corners=$3
paths=$4

# Report the design
design_log=$dir/timing_${corners%% *}.log
design_figures "$design_log" ""
echo "synth: $design has $cells cells in $cell_area um2 and macros in $macro_area um2"
if ! grep -q '^macro ' "$design_log"; then
  echo "synth: macro list missing from the reports"
  missing=1
fi
awk '$1 == "macro" { printf "synth:   %-20s %5d\n", $2, $3 }' "$design_log"

# Report each corner
for corner in $corners; do
  corner_figures "$dir/timing_$corner.log" "$corner" "$paths" "$dir/paths_$corner.txt" ""
  echo "synth: $corner setup slack $setup ps, TNS $tns ps, hold slack $hold ps"
  printf "synth:   %8s  %-12s %-12s %s\n" slack from to path
  awk '{ printf "synth:   %8s  %-12s %-12s %s -> %s\n", $1, $2, $3, $4, $5 }' "$dir/paths_$corner.txt"
done

if [ "$missing" -ne 0 ]; then
  echo "synth: $design failed, see $dir"
  exit 1
fi
echo "synth: $design done, reports in $dir"
endef

# Time a synthesized netlist at each corner
# $(call syn_timing,<flow command>,<folder>,<name>) leaves timing_<corner>.log in the folder. A
# failed corner ends the loop, and the summary then fails on its unfinished report.
syn_timing = for corner in $(SYN_CORNERS); do \
	echo "synth: timing $(3) at $$corner"; \
	$(1) run RUN_SCRIPT=$(BUILD_DIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing_$$corner \
		CORNERS=$$corner SYN_PATHS=$(SYN_PATHS) > $(2)/timing_$$corner.log 2>&1 || \
		{ tail -n 20 $(2)/timing_$$corner.log; echo "synth: $(3) timing at $$corner failed"; break; }; \
	done

# Write the timing script and a summary script that starts with the report reading
# $(call syn_scripts,<summary file>,<summary variable>)
syn_scripts = $(shell mkdir -p $(BUILD_DIR)/syn $(dir $(1)))$(file >$(BUILD_DIR)/syn/timing.tcl,$(value \
	SYN_TIMING_TCL))$(file >$(1),$(value SYN_REPORT_SH))$(file >>$(1),$(value $(2)))

include $(ROOT)/syn/units.mk

SYN_UNITS ?= $(MBO_BUILD_UNITS_$(SYN_BUILD))

# Run the flow's synthesis of one unit alone, at the sizes of its build
syn_unit_flow = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp TERM=dumb MBO_BUILD=$(1) \
	MBO_UNIT=$(2) MBO_UNIT_PARAMS='$(call mbo_unit_params,$(2),$(1))' \
	make --no-print-directory -C $(BUILD_DIR)/syn/$(1)_units/$(2) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD_DIR)/syn/$(1)_units/$(2) \
	NUM_CORES=$(NUM_CORES)

# Synthesize and time one unit, going on to the next one if it fails
# A failed synthesis removes its statistics and every run starts without timing reports, so the
# summary cannot report old figures.
syn_unit_dir = $(BUILD_DIR)/syn/$(1)_units/$(2)
syn_unit_run = echo "synth: yosys $(2) alone, log in $(call syn_unit_dir,$(1),$(2))/synth.log"; \
	mkdir -p $(call syn_unit_dir,$(1),$(2)); rm -f $(call syn_unit_dir,$(1),$(2))/timing_*.log; \
	if $(call syn_unit_flow,$(1),$(2)) synth > $(call syn_unit_dir,$(1),$(2))/synth.log 2>&1; then \
		$(call syn_timing,$(call syn_unit_flow,$(1),$(2)),$(call syn_unit_dir,$(1),$(2)),$(2)); \
	else \
		tail -n 20 $(call syn_unit_dir,$(1),$(2))/synth.log; echo "synth: $(2) flow failed"; \
		rm -f $(call syn_unit_dir,$(1),$(2))/reports/asap7/*/base/synth_stat.txt; \
	fi

# Summary of the unit runs
define SYN_UNITS_SH
dir=$1
build=$2
corners=$3
shift 3
total=0
echo "synth: cells per unit of the $build build, each unit synthesized alone"
printf "synth:   %-10s %8s %10s %7s\n" unit cells "area um2" macros
for unit in "$@"; do
  stat=$(ls $dir/$unit/reports/asap7/*/base/synth_stat.txt 2>/dev/null | head -n 1)
  if [ -z "$stat" ]; then
    echo "synth: $unit report missing"
    missing=1
    continue
  fi
  # Split the cell list into standard cells and macros
  line=$(awk '
    $1 ~ /^[0-9]+$/ && $3 ~ /_ASAP7_/ { cells += $1; area += $2 }
    $1 ~ /^[0-9]+$/ && $3 ~ /^fake/ { macros += $1 }
    / cells$/ { listed = $1 }
    END { printf "%d %.1f %d %d", cells, area, macros, listed }
  ' "$stat")
  set -- $line "$@"
  cells=$1 area=$2 macros=$3 listed=$4
  shift 4
  if [ "$listed" -eq 0 ] || [ $((cells + macros)) -ne "$listed" ]; then
    echo "synth: $unit cell list of $stat not parsed"
    missing=1
    continue
  fi
  total=$((total + cells))
  printf "synth:   %-10s %8d %10s %7d\n" "$unit" "$cells" "$area" "$macros"
done
printf "synth:   %-10s %8d\n" total "$total"

# Report the timing of each unit alone, with the worst setup path of each corner
echo "synth: timing per unit of the $build build in ps, after driver resizing"
printf "synth:   %-10s %-6s %8s %10s %8s  %s\n" unit corner setup TNS hold "worst setup path"
for unit in "$@"; do
  if [ ! -d "$dir/$unit" ]; then
    echo "synth: $unit timing reports missing"
    missing=1
    continue
  fi
  for corner in $corners; do
    corner_figures "$dir/$unit/timing_$corner.log" "$corner" 1 "$dir/$unit/paths_$corner.txt" "$unit "
    start='' end=''
    read -r slack from to start end < "$dir/$unit/paths_$corner.txt"
    printf "synth:   %-10s %-6s %8s %10s %8s  %s -> %s\n" "$unit" "$corner" "$setup" "$tns" "$hold" \
      "${start:-missing}" "${end:-missing}"
  done
done

if [ "$missing" -ne 0 ]; then
  echo "synth: unit runs of $build failed, see $dir"
  exit 1
fi
endef

.PHONY: synth synth-pf synth-sriov synth-units synth-pf-units synth-sriov-units

synth: synth-$(SYN_BUILD) synth-$(SYN_BUILD)-units

synth-units: synth-$(SYN_BUILD)-units

# Synthesize and time each unit alone
# The whole build is flattened, so its netlist keeps no unit boundary to count by.
synth-pf-units synth-sriov-units: synth-%-units:
	$(call syn_scripts,$(BUILD_DIR)/syn/$*_units/summary.sh,SYN_UNITS_SH)
	@$(foreach unit,$(filter $(MBO_BUILD_UNITS_$*),$(SYN_UNITS)),$(call syn_unit_run,$*,$(unit));)
	@bash $(BUILD_DIR)/syn/$*_units/summary.sh $(BUILD_DIR)/syn/$*_units $* "$(SYN_CORNERS)" \
		$(filter $(MBO_BUILD_UNITS_$*),$(SYN_UNITS))

synth-pf synth-sriov: synth-%:
	$(call syn_scripts,$(BUILD_DIR)/syn/$*/summary.sh,SYN_SUMMARY_SH)
	@echo "synth: yosys $* on $(NUM_CORES) cores, log in $(BUILD_DIR)/syn/$*/synth.log"
	@$(call syn_flow,$*) synth > $(BUILD_DIR)/syn/$*/synth.log 2>&1 || \
		{ tail -n 40 $(BUILD_DIR)/syn/$*/synth.log; echo "synth: $* flow failed"; exit 1; }
	@rm -f $(BUILD_DIR)/syn/$*/timing_*.log
	@$(call syn_timing,$(call syn_flow,$*),$(BUILD_DIR)/syn/$*,$*)
	@bash $(BUILD_DIR)/syn/$*/summary.sh $(BUILD_DIR)/syn/$* mbo_nvme_$* "$(SYN_CORNERS)" $(SYN_PATHS)

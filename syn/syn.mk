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

# Summary of the flow reports
define SYN_SUMMARY_SH
dir=$1
design=$2
corners=$3
paths=$4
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

# Report the design
design_log=$dir/timing_${corners%% *}.log
cells=$(value "$design_log" "cells ")
cell_area=$(value "$design_log" "cell_area ")
macro_area=$(value "$design_log" "macro_area ")
need "cell count" "$cells"
need "cell area" "$cell_area"
need "macro area" "$macro_area"
echo "synth: $design has $cells cells in $cell_area um2 and macros in $macro_area um2"
if ! grep -q '^macro ' "$design_log"; then
  echo "synth: macro list missing from the reports"
  missing=1
fi
awk '$1 == "macro" { printf "synth:   %-20s %5d\n", $2, $3 }' "$design_log"

# Report each corner
for corner in $corners; do
  log=$dir/timing_$corner.log
  setup=$(value "$log" "worst slack max ")
  tns=$(value "$log" "tns max ")
  hold=$(value "$log" "worst slack min ")
  need "setup slack at $corner" "$setup"
  need "setup TNS at $corner" "$tns"
  need "hold slack at $corner" "$hold"
  if ! grep -q "^section end $corner" "$log"; then
    echo "synth: timing run at $corner did not finish"
    missing=1
  fi
  echo "synth: $corner setup slack $setup ps, TNS $tns ps, hold slack $hold ps"
  awk -v corner="$corner" -v paths="$paths" '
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
  ' "$log" | sort -g | head -n "$paths" > "$dir/paths_$corner.txt"
  if [ ! -s "$dir/paths_$corner.txt" ]; then
    echo "synth: worst paths at $corner missing from the reports"
    missing=1
  fi
  printf "synth:   %8s  %-12s %-12s %s\n" slack from to path
  awk '{ printf "synth:   %8s  %-12s %-12s %s -> %s\n", $1, $2, $3, $4, $5 }' "$dir/paths_$corner.txt"
done

if [ "$missing" -ne 0 ]; then
  echo "synth: $design failed, see $dir"
  exit 1
fi
echo "synth: $design done, reports in $dir"
endef

include $(ROOT)/syn/units.mk

SYN_UNITS ?= $(MBO_BUILD_UNITS_$(SYN_BUILD))

# Run the flow's synthesis of one unit alone, at the sizes of its build
syn_unit_flow = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp TERM=dumb MBO_BUILD=$(1) \
	MBO_UNIT=$(2) MBO_UNIT_PARAMS='$(call mbo_unit_params,$(2),$(1))' \
	make --no-print-directory -C $(BUILD_DIR)/syn/$(1)_units/$(2) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD_DIR)/syn/$(1)_units/$(2) \
	NUM_CORES=$(NUM_CORES)

# Synthesize one unit, going on to the next one if it fails
# A failed run removes its statistics, so the summary cannot report old figures.
syn_unit_run = echo "synth: yosys $(2) alone, log in $(BUILD_DIR)/syn/$(1)_units/$(2)/synth.log"; \
	mkdir -p $(BUILD_DIR)/syn/$(1)_units/$(2); \
	$(call syn_unit_flow,$(1),$(2)) synth > $(BUILD_DIR)/syn/$(1)_units/$(2)/synth.log 2>&1 || \
	{ tail -n 20 $(BUILD_DIR)/syn/$(1)_units/$(2)/synth.log; echo "synth: $(2) flow failed"; \
	rm -f $(BUILD_DIR)/syn/$(1)_units/$(2)/reports/asap7/*/base/synth_stat.txt; }

# Summary of the unit runs
define SYN_UNITS_SH
dir=$1
build=$2
shift 2
missing=0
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
if [ "$missing" -ne 0 ]; then
  echo "synth: unit runs of $build failed, see $dir"
  exit 1
fi
endef

.PHONY: synth synth-pf synth-sriov synth-units synth-pf-units synth-sriov-units

synth: synth-$(SYN_BUILD) synth-$(SYN_BUILD)-units

synth-units: synth-$(SYN_BUILD)-units

# Synthesize each unit alone for its cell count
# The whole build is flattened, so its netlist keeps no unit boundary to count by.
synth-pf-units synth-sriov-units: synth-%-units:
	$(shell mkdir -p $(BUILD_DIR)/syn/$*_units)$(file >$(BUILD_DIR)/syn/$*_units/summary.sh,$(value SYN_UNITS_SH))
	@$(foreach unit,$(filter $(MBO_BUILD_UNITS_$*),$(SYN_UNITS)),$(call syn_unit_run,$*,$(unit));)
	@bash $(BUILD_DIR)/syn/$*_units/summary.sh $(BUILD_DIR)/syn/$*_units $* $(filter $(MBO_BUILD_UNITS_$*),$(SYN_UNITS))

synth-pf synth-sriov: synth-%:
	$(shell mkdir -p $(BUILD_DIR)/syn/$*)$(file >$(BUILD_DIR)/syn/$*/timing.tcl,$(value SYN_TIMING_TCL))$(file >$(BUILD_DIR)/syn/$*/summary.sh,$(value SYN_SUMMARY_SH))
	@echo "synth: yosys $* on $(NUM_CORES) cores, log in $(BUILD_DIR)/syn/$*/synth.log"
	@$(call syn_flow,$*) synth > $(BUILD_DIR)/syn/$*/synth.log 2>&1 || \
		{ tail -n 40 $(BUILD_DIR)/syn/$*/synth.log; echo "synth: $* flow failed"; exit 1; }
	@for corner in $(SYN_CORNERS); do \
		echo "synth: timing $* at $$corner"; \
		$(call syn_flow,$*) run RUN_SCRIPT=$(BUILD_DIR)/syn/$*/timing.tcl \
			RUN_LOG_NAME_STEM=timing_$$corner CORNERS=$$corner SYN_PATHS=$(SYN_PATHS) \
			> $(BUILD_DIR)/syn/$*/timing_$$corner.log 2>&1 || \
			{ tail -n 40 $(BUILD_DIR)/syn/$*/timing_$$corner.log; echo "synth: $* timing at $$corner failed"; exit 1; }; \
	done
	@bash $(BUILD_DIR)/syn/$*/summary.sh $(BUILD_DIR)/syn/$* mbo_nvme_$* "$(SYN_CORNERS)" $(SYN_PATHS)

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
set units [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
    # Count a cell under its unit when its name keeps the unit path, which holds for flops and
    # named cells; the cells that technology mapping names itself carry no unit
    if {[regexp {u_nvme[^A-Za-z0-9_]+(u_[A-Za-z0-9_]+)} [$inst getName] -> unit]} {
      dict incr units $unit
    } else {
      dict incr units unattributed
    }
  }
}
puts "section design"
puts "cells $cell_count"
puts [format "cell_area %.1f" $cell_area]
puts [format "macro_area %.1f" $macro_area]
dict for {name count} $macros {
  puts "macro $name $count"
}
dict for {name count} $units {
  puts "unit $name $count"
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

# Report the cells of each unit, because layout runs unit by unit past 40,000 cells
if ! grep -q '^unit ' "$design_log"; then
  echo "synth: cell count per unit missing from the reports"
  missing=1
fi
echo "synth: cells per unit, by instance name"
awk '$1 == "unit" { printf "synth:   %-20s %7d\n", $2, $3 }' "$design_log" | sort -k3 -n -r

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

.PHONY: synth synth-pf synth-sriov

synth: synth-$(SYN_BUILD)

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

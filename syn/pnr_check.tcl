# Layout check of one unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Read the extracted parasitics of the routed unit
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "pnr: $spef missing"
  exit 1
}
read_spef $spef

set block [ord::get_db_block]
set micron [expr {double([$block getDbUnitsPerMicron])}]

# Count the logic cells, leaving out fill, tap and decap cells
set cell_count 0
set cell_area 0.0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macro_count
    continue
  }
  if {[$master getType] ne "CORE" || [regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $micron / $micron}]
}
puts "pnr cells $cell_count"
puts [format "pnr cell_area %.1f" $cell_area]
puts "pnr macros $macro_count"

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr unrouted $unrouted"

# Report setup and hold at each corner
# Take the worst group, so that recovery and removal of the reset count too.
proc worst_slack {corner delay} {
  set file [file join $::env(LOG_DIR) pnr_slack.txt]
  report_checks -path_delay $delay -scenes $corner -format slack_only -digits 1 > $file
  set stream [open $file]
  set worst ""
  foreach line [split [read $stream] "\n"] {
    if {[regexp {^\S+\s+(-?[0-9.]+)$} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  close $stream
  if {$worst eq ""} {
    puts "pnr: no $delay slack at $corner"
    exit 1
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  puts [format "pnr setup %s %.1f" $corner [worst_slack $corner max]]
  puts [format "pnr hold %s %.1f" $corner [worst_slack $corner min]]
}
puts "pnr end"

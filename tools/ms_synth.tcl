# ============================================================================
# ms_synth.tcl : gatesyn synthesis and timing report of one top
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
array set option {-top {} -list {} -sdc {} -out {} -threads 1 -effort medium -paths 10}
set libraries {}
set defines   {}
set sources   {}
set dont_use  {}
set parameters {}
set units     {}

if {[llength $argv] % 2 != 0} {
  error "ms_synth.tcl: arguments come in pairs: $argv"
}
foreach {name value} $argv {
  switch -- $name {
    -lib      {lappend libraries $value}
    -define   {lappend defines $value}
    -source   {lappend sources $value}
    -dont_use {lappend dont_use $value}
    -param    {lappend parameters $value}
    -unit     {lappend units $value}
    -top - -list - -sdc - -out - -threads - -effort - -paths {set option($name) $value}
    default   {error "ms_synth.tcl: unknown argument $name"}
  }
}
foreach name {-top -list -sdc -out} {
  if {$option($name) eq {}} {
    error "ms_synth.tcl: $name is missing"
  }
}
if {[llength $libraries] == 0} {
  error "ms_synth.tcl: no -lib given"
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Paths in a list count from the list's own folder, as with -F
proc read_file_list {path includes_name files_name} {
  upvar $includes_name includes
  upvar $files_name files
  set folder [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
        foreach include [split [string trimright $folders +] +] {
          lappend includes [file join $folder $include]
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "ms_synth.tcl: $path: option $word is not supported in a file list"
      } else {
        lappend files [file join $folder $word]
      }
    }
  }
}

set includes {}
set files {}
read_file_list $option(-list) includes files
foreach source $sources {
  lappend files [file normalize $source]
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set_thread_count $option(-threads)

read_liberty -dont_use $dont_use $libraries

set read_command [list read_rtl -top $option(-top)]
foreach include $includes {
  lappend read_command -include $include
}
foreach define $defines {
  lappend read_command -define $define
}
foreach parameter $parameters {
  lappend read_command -parameter $parameter
}
{*}$read_command {*}$files

set_reset_inputs rst_n

# Registers keep their polarity, so the netlist can be proved against the RTL
set_design_rules -same_polarity

link_design $option(-top)

# Resets are unbuffered before placement
set ms_before_placement 1
read_sdc $option(-sdc)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
file mkdir $option(-out)
synthesize -effort $option(-effort) -stages [file join $option(-out) stages]

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
# The worst path from the registers and macros of each unit instance to
# those of the other units. Cells of a flattened instance keep its path as
# a dotted prefix.
proc report_unit_paths {units} {
  if {[llength $units] == 0} {
    puts "no units given"
    return
  }
  foreach unit $units {
    set owned($unit) {}
  }
  set cells [concat [all_registers -cells] [get_cells -quiet -filter is_memory==true *]]
  foreach cell $cells {
    set name [get_name $cell]
    foreach unit $units {
      if {[string first "$unit." $name] == 0} {
        lappend owned($unit) $cell
        break
      }
    }
  }
  foreach unit $units {
    puts "from $unit"
    if {[llength $owned($unit)] == 0} {
      puts "no cells in $unit"
      continue
    }
    set others {}
    foreach other $units {
      if {$other ne $unit} {
        set others [concat $others $owned($other)]
      }
    }
    report_checks -from $owned($unit) -to $others -path_count 1 -format end
  }
}

# synth_report.py fails the run when one of these sections is missing
puts "==== section results"
report_results
puts "==== section worst paths"
report_checks -path_count $option(-paths) -format end
puts "==== section path detail"
report_checks -path_count 3
puts "==== section estimate"
report_estimate -path_count 4
puts "==== section unit paths"
report_unit_paths $units
puts "==== section memories"
report_memories
puts "==== section cells"
report_cell_usage -flat
puts "==== section end"

write_netlist [file join $option(-out) $option(-top).v]

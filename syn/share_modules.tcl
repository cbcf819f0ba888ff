# read_slang elaborates every instance into a module of its own, named
# <module>$<instance path>, even when the bodies are identical. Identical
# bodies are merged back here, leaves first, so that each distinct module is
# synthesized once instead of once per instance.

set top $::env(DESIGN_NAME)

# private names are numbered per module so that copies compare equal
yosys rename -enumerate

set dump [file join $::env(RESULTS_DIR) 1_1_yosys_share.rtlil]
yosys write_rtlil $dump
set handle [open $dump r]
set text [read $handle]
close $handle
file delete $dump

# module bodies
set bodies [dict create]
set children [dict create]
set name ""
foreach line [split $text "\n"] {
  if { $name eq "" } {
    if { [string match {module \\*} $line] } {
      set name [string range $line 8 end]
      set lines {}
      set types {}
    }
    continue
  }
  if { $line ne "end" } {
    lappend lines $line
    if { [regexp {^  cell \\(\S+) } $line match type] && [string first {$} $type] >= 0 } {
      lappend types $type
    }
    continue
  }
  if { [string first {$} $name] >= 0 } {
    dict set bodies $name [join $lines "\n"]
    dict set children $name [lsort -unique $types]
  }
  set name ""
}
unset text

proc share_target { merged name } {
  while { [dict exists $merged $name] } {
    set name [dict get $merged $name]
  }
  return $name
}

# merge until no parent changes
set merged [dict create]
set changed 1
while { $changed } {
  set changed 0
  set first [dict create]
  dict for {name body} $bodies {
    if { [dict exists $merged $name] } {
      continue
    }
    set renames {}
    foreach child [dict get $children $name] {
      set target [share_target $merged $child]
      if { $target ne $child } {
        lappend renames "cell \\$child " "cell \\$target "
      }
    }
    set base [lindex [split $name {$}] 0]
    set key "$base\n[string map $renames $body]"
    if { [dict exists $first $key] } {
      dict set merged $name [dict get $first $key]
      set changed 1
    } else {
      dict set first $key $name
    }
  }
}
unset bodies

dict for {name target} $merged {
  yosys chtype -map $name [share_target $merged $name]
}
yosys hierarchy -top $top

# a module left with one body takes its plain name
set kept [dict create]
foreach name [dict keys $children] {
  if { ![dict exists $merged $name] } {
    dict lappend kept [lindex [split $name {$}] 0] $name
  }
}
dict for {base names} $kept {
  if { [llength $names] == 1 } {
    yosys rename [lindex $names 0] $base
    yosys chtype -map [lindex $names 0] $base
  }
}
yosys hierarchy -check -top $top

puts "shared modules: [dict size $children] elaborated, [dict size $merged] merged"

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
  return $::env($name)
}

# Source files of a list, one a line, with comments and blank lines skipped
proc list_files {list_file root} {
  set files {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files [file join $root $line]
  }
  close $channel
  return $files
}

# Simulator file lists for synthesis

# Expand a list into sources, include folders and defines
proc read_words {path} {
  set channel [open $path]
  set text [regsub -all -line {//.*$} [read $channel] {}]
  close $channel
  return [regexp -all -inline {\S+} $text]
}

proc read_list {path} {
  set words [read_words $path]
  set options {}
  set sources {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      lassign [read_list [lindex $words [incr index]]] more_options more_sources
      lappend options {*}$more_options
      lappend sources {*}$more_sources
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> folder]} {
      lappend options -include $folder
    } elseif {[regexp {^\+define\+(\w+)$} $word -> name]} {
      lappend options -define $name=1
    } elseif {[string match {[-+]*} $word]} {
      error "$path: option '$word' is not understood"
    } else {
      lappend sources $word
    }
  }
  return [list $options $sources]
}

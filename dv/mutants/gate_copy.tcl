# Copy a mutant's RTL file into the current folder with its module renamed <module>_gate
set source [lindex $argv 0]
set name [lindex $argv 1]

set handle [open $source]
set text [read $handle]
close $handle
if {[regsub "\\mmodule $name\\M" $text "module ${name}_gate" text] != 1} {
  error "no module $name in $source"
}
set handle [open ${name}_gate.v w]
puts -nonewline $handle $text
close $handle

# Reset timing after placement

# Read the constraints again with the reset timed, now that placement has
# buffered its net
set gx_reset_buffered 1
source [file join [file dirname [info script]] .. gx_xpf.sdc]

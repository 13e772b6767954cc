# Slice synthesis in the reduced build: the define set here holds for every
# file that the slice script reads afterwards.
read_rtl -define GXA_REDUCED
source [file join [file dirname [info script]] synth_slice.tcl]

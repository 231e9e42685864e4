# Opens and dead ends in a routed layout (env KUF_ODB): prints the fault count
read_db $::env(KUF_ODB)
set faults [check_wiring]
puts "wiring_faults $faults"

-Weverything

# Unused signals, ports and parameters are checked by Verilator, whose waivers name each one.
-Wno-unused
-Wundriven-port

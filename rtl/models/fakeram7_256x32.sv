// Simulation model of the ASAP7 fakeram7_256x32 one-port macro.
`include "lbo_fakeram_model.svh"
`LBO_FAKERAM_MODEL(fakeram7_256x32, 256, 32)

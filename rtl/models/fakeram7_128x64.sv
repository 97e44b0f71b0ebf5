// Simulation model of the ASAP7 fakeram7_128x64 one-port macro.
`include "lbo_fakeram_model.svh"
`LBO_FAKERAM_MODEL(fakeram7_128x64, 128, 64)

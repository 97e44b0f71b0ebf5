// Simulation model of the ASAP7 fakeram7_256x256 one-port macro.
`include "lbo_fakeram_model.svh"
`LBO_FAKERAM_MODEL(fakeram7_256x256, 256, 256)

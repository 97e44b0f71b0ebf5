// Simulation model of the ASAP7 fakeram7_64x256 one-port macro.
`include "lbo_fakeram_model.svh"
`LBO_FAKERAM_MODEL(fakeram7_64x256, 64, 256)

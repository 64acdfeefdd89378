// Synthesis harness of the sbuf unit (make synth): the sample buffer with its clock gate and
// snapshot capture. Needs rtl/common/common.f and rtl/sbuf/sbuf.f before it.
syn/rtl/acg_syn_sbuf.sv

// Wrappers tiled on simulation models of the memory macros
+define+UTM_ASAP7_MACROS
-F ram.f
macros/utm_sim_macro_1rw.sv
macros/utm_sim_macro_1r1w.sv
macros/fakeram7_128x64.sv
macros/fakeram7_2048x39.sv
macros/fakeram7_256x256.sv
macros/fakeram7_256x32.sv
macros/fakeram7_256x34.sv
macros/fakeram7_64x21.sv
macros/fakeram7_64x25.sv
macros/fakeram7_64x256.sv
macros/fakeram7_64x28.sv
macros/fakeregfile_128x64.sv
macros/fakeregfile_32x46.sv
macros/fakeregfile_64x64.sv

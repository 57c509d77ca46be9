// Wrappers tiled on simulation models of the memory macros
+define+UTM_ASAP7_MACROS
-F ram.f
-F macros/macros.f

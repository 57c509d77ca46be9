// Measurement geometry of the performance targets
+define+UTM_D=8
+define+UTM_LEVELS=4
+define+UTM_PORTS=8
+define+UTM_OWNERS=64
+define+UTM_CACHE_BLOCKS=4
-F utm.f

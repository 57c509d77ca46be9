// Smallest heap
+define+UTM_D=4
+define+UTM_LEVELS=2
+define+UTM_PORTS=8
+define+UTM_OWNERS=64
+define+UTM_CACHE_BLOCKS=64
-F utm.f

// Default geometry, also synthesized with macros
+define+UTM_D=32
+define+UTM_LEVELS=4
+define+UTM_PORTS=8
+define+UTM_OWNERS=64
+define+UTM_CACHE_BLOCKS=64
-F utm.f

// One port and one owner
+define+UTM_D=32
+define+UTM_LEVELS=4
+define+UTM_PORTS=1
+define+UTM_OWNERS=1
+define+UTM_CACHE_BLOCKS=64
-F utm.f

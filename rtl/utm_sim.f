// Design with every checker bound in
-F utm.f
-F utm_checkers.f

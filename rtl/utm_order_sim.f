-F utm_order.f
utm_reset_seen.sv
utm_order_checker.sv

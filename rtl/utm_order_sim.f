-F utm_order.f
utm_order_checker.sv

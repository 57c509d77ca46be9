utm_pkg.sv
utm_order_deps.sv
utm_order.sv

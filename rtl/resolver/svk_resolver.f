rtl/resolver/svk_resolver_pkg.sv
rtl/resolver/svk_resolver_burst.sv
rtl/resolver/svk_resolver_front.sv
rtl/resolver/svk_resolver_emit.sv
rtl/resolver/svk_resolver_select.sv
rtl/resolver/svk_resolver.sv

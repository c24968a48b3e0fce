rtl/resolver/svk_resolver.sv

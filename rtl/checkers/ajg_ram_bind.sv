// Bind of the RAM pin timing check into every single-port RAM wrapper
bind ajg_ram_sp ajg_ram_chk #(
    .PINS_W            (2 + AW + WIDTH),
    .KEEP_THROUGH_RESET(KEEP_THROUGH_RESET != 0)
) u_ram_chk (
    .clk (clk),
    .pins({ce, we, addr, wdata})
);

// BIST slice start checker

module kh_bist_start_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input array_maint_t   [ARRAYS-1:0] bist_safety_maint,
    input logic                        bist_safety_slice_valid,
    input array_id_e                   bist_safety_slice_array,
    input maint_offline_t              bist_safety_slice,
    input logic                        safety_bist_slice_clear
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Take a slice offline only in the cycle after it was shown with its rows clear of scrubs, and
  // keep it while offline
  for (genvar a = 0; a < ARRAYS; a++) begin : g_array
    bist_slice_start_clean :
    assert property (bist_safety_maint[a].offline.valid &&
                     !$past(bist_safety_maint[a].offline.valid) |->
                     $past(bist_safety_slice_valid && bist_safety_slice_array == array_id_e'(a) &&
                           safety_bist_slice_clear) &&
                     $past(bist_safety_slice.bank) == bist_safety_maint[a].offline.bank &&
                     $past(bist_safety_slice.slice) == bist_safety_maint[a].offline.slice);

    bist_slice_kept_offline :
    assert property (bist_safety_maint[a].offline.valid &&
                     $past(bist_safety_maint[a].offline.valid) |->
                     $stable(bist_safety_maint[a].offline));
  end

endmodule

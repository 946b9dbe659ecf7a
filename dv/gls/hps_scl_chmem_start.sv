// Random start contents of the channel memory of the decoder core in RTL at gate level.
module hps_scl_chmem_start;

  // A plain write passes the old value through the clamp of the accumulate
  // path, so an unknown word stays unknown after it is written. The arrays
  // start from random data instead, as a flop array does in silicon.
  initial begin
    for (int row = 0; row < hps_scl_pkg::RowNum / 2; row++) begin
      for (int lane = 0; lane < hps_scl_pkg::LaneNum; lane++) begin
        hps_scl_chmem.g_half[0].g_bank[0].mem[row][lane] = hps_pkg::LlrW'($urandom);
        hps_scl_chmem.g_half[0].g_bank[1].mem[row][lane] = hps_pkg::LlrW'($urandom);
        hps_scl_chmem.g_half[1].g_bank[0].mem[row][lane] = hps_pkg::LlrW'($urandom);
        hps_scl_chmem.g_half[1].g_bank[1].mem[row][lane] = hps_pkg::LlrW'($urandom);
      end
    end
  end

endmodule

bind hps_scl_chmem hps_scl_chmem_start u_start ();

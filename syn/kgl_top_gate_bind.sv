// Port checks of kgl_top in the gate-level build
//
// The netlist has no internal nets to bind to. The synchronized reset is
// taken from rst_n, which releases the checks two cycles early while the
// outputs are still held quiet. The internal inputs are tied off, so the
// drain and admission clear checks have nothing to see here.
bind kgl_top kgl_top_chk #(
    .NUM_BLOCKS               (NUM_BLOCKS)
) u_kgl_top_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rst_sync_n               (rst_n),
    .apb_psel                 (apb_psel),
    .apb_penable              (apb_penable),
    .apb_pwrite               (apb_pwrite),
    .apb_paddr                (apb_paddr),
    .apb_pwdata               (apb_pwdata),
    .apb_prdata               (apb_prdata),
    .apb_pready               (apb_pready),
    .apb_pslverr              (apb_pslverr),
    .m_axis_tdata             (m_axis_tdata),
    .m_axis_tvalid            (m_axis_tvalid),
    .m_axis_tlast             (m_axis_tlast),
    .m_axis_tready            (m_axis_tready),
    .lane_ctrl_commit_ack     ('0),
    .lane_ctrl_apply          ('0),
    .build_ctrl_block_empty   ('1),
    .ctrl_admit_block_clear   ('0),
    .build_admit_single_valid (1'b0),
    .build_admit_single_block ('0),
    .lane_ctrl_state          ({NUM_BLOCKS{kgl_pkg::BLOCK_DISABLED}}),
    .lane_build_hit_valid     ('0)
);

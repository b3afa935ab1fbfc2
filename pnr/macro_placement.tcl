# Macro placement of the full-size default build

# The macro placer took 17 minutes on this block, so the flow starts from the arrangement it
# chose and the placer only places macros that are not listed. Each macro gets a soft halo
# of 6 um on its pin side and a row's half height elsewhere, in um left, below, right and
# above as it is turned. Names that the netlist lacks are passed over.

set placements {
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 2.187 188.616 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 60.167 111.816 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 16.682 149.976 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 45.672 112.632 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 6.304 77.928 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 45.785 270.048 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[6\].g_tile.u_tile} 2.187 112.632 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[7\].g_tile.u_tile} 16.682 228.288 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 16.682 188.04 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[1\].g_tile.u_tile} 84.644 109.752 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[2\].g_tile.u_tile} 2.187 150.552 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[3\].g_tile.u_tile} 31.177 112.632 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[4\].g_tile.u_tile} 20.799 78.504 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[5\].g_tile.u_tile} 31.177 270.048 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[6\].g_tile.u_tile} 16.682 112.632 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[7\].g_tile.u_tile} 2.187 228.24 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 15.902 422.64 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 80.527 363.12 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 16.682 351.696 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 16.682 312.144 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 31.177 380.352 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 108.552 265.44 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[6\].g_tile.u_tile} 2.187 387.6 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[7\].g_tile.u_tile} 2.187 270.048 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 30.397 422.64 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[1\].g_tile.u_tile} 60.167 363.12 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[2\].g_tile.u_tile} 2.187 350.592 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[3\].g_tile.u_tile} 2.187 311.376 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[4\].g_tile.u_tile} 45.672 371.712 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[5\].g_tile.u_tile} 88.627 268.272 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[6\].g_tile.u_tile} 16.682 387.6 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[7\].g_tile.u_tile} 16.682 269.52 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_return_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 250.091 361.152 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_tag_pool.u_quarantine.u_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 28.437 465.264 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_tag_pool.u_quarantine.u_ram.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 49.698 464.736 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_timeout.u_issue_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 209.036 358.416 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.g_read_path.u_read_path.u_tracker.u_timeout.u_issue_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 230.476 358.272 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_header_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 493.07 282.672 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_header_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 521.677 284.832 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 428.82 219.168 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 401.779 36.216 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 333.919 59.928 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 371.104 17.688 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 416.292 137.256 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 355.284 105.432 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[6\].g_tile.u_tile} 365.52 141.048 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[7\].g_tile.u_tile} 405.518 183.072 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 450.11 218.784 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[1\].g_tile.u_tile} 380.441 36.216 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[2\].g_tile.u_tile} 348.825 59.928 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[3\].g_tile.u_tile} 350.287 17.688 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[4\].g_tile.u_tile} 395.381 137.256 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[5\].g_tile.u_tile} 370.355 105.336 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[6\].g_tile.u_tile} 380.553 150.816 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[7\].g_tile.u_tile} 426.479 183.072 R0 {6 0.135 0.135 0.135}
  {g_side\[0\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 340.843 227.976 R180 {0.135 0.135 6 0.135}
  {g_side\[0\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 376.294 212.808 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 384.547 240.792 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 369.546 195.432 MX {6 0.135 0.135 0.135}
  {g_side\[0\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 362.456 230.448 MY {0.135 0.135 6 0.135}
  {g_side\[0\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 389.569 213.624 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 521.677 219.6 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 521.677 104.136 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 476.972 73.944 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 521.677 69.336 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 506.915 181.104 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 521.677 179.52 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[6\].g_tile.u_tile} 492.687 219.6 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[0\].g_column\[7\].g_tile.u_tile} 507.054 34.296 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 507.182 219.6 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[1\].g_tile.u_tile} 506.915 104.136 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[2\].g_tile.u_tile} 491.556 73.944 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[3\].g_tile.u_tile} 507.054 68.28 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[4\].g_tile.u_tile} 506.915 142.08 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[5\].g_tile.u_tile} 521.677 141.264 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[6\].g_tile.u_tile} 478.192 219.6 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_even.g_macros.g_bank\[1\].g_column\[7\].g_tile.u_tile} 521.677 35.448 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 411.251 36.504 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 447.152 73.224 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 447.536 2.328 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 492.559 36.36 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 380.441 2.328 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 447.152 37.416 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[6\].g_tile.u_tile} 411.251 2.328 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[0\].g_column\[7\].g_tile.u_tile} 492.559 2.472 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 432.432 37.56 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[1\].g_tile.u_tile} 462.279 73.944 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[2\].g_tile.u_tile} 463.132 2.952 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[3\].g_tile.u_tile} 477.784 36.36 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[4\].g_tile.u_tile} 401.779 2.328 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[5\].g_tile.u_tile} 462.396 38.52 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[6\].g_tile.u_tile} 432.234 2.328 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_cbuf.u_odd.g_macros.g_bank\[1\].g_column\[7\].g_tile.u_tile} 477.784 2.472 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_return_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 331.954 106.296 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_tag_pool.u_quarantine.u_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 114.049 54.552 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_tag_pool.u_quarantine.u_ram.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 98.754 56.52 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_timeout.u_issue_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 272.107 132.456 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.g_read_path.u_read_path.u_tracker.u_timeout.u_issue_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 304.2 106.104 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_header_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 265.322 352.032 MY {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_header_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 286.846 379.44 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 123.599 215.496 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 64.284 73.656 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 88.593 143.64 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 114.864 177.528 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 93.274 109.752 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 49.789 77.928 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[6\].g_tile.u_tile} 118.959 142.104 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[0\].g_column\[7\].g_tile.u_tile} 138.308 215.496 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 108.541 215.4 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[1\].g_tile.u_tile} 89.213 72.456 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[2\].g_tile.u_tile} 66.016 145.704 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[3\].g_tile.u_tile} 99.76 177.816 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[4\].g_tile.u_tile} 113.634 107.736 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[5\].g_tile.u_tile} 35.294 78.504 R180 {0.135 0.135 6 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[6\].g_tile.u_tile} 103.851 143.64 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_dir.u_posted_queue.u_payload_ram.g_macros.g_bank\[1\].g_column\[7\].g_tile.u_tile} 129.964 177.384 MX {6 0.135 0.135 0.135}
  {g_side\[1\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 202.909 337.872 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 195.882 356.208 MY {0.135 0.135 6 0.135}
  {g_side\[1\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 218.387 340.128 MY {0.135 0.135 6 0.135}
  {g_side\[1\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[3\].g_tile.u_tile} 169.802 346.08 MY {0.135 0.135 6 0.135}
  {g_side\[1\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[4\].g_tile.u_tile} 189.004 348.72 R0 {6 0.135 0.135 0.135}
  {g_side\[1\].u_port.u_np_hold.u_held_ram.g_macros.g_bank\[0\].g_column\[5\].g_tile.u_tile} 137.62 340.608 MY {0.135 0.135 6 0.135}
  {u_audit_log.u_even_bank.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 304.69 155.016 MX {6 0.135 0.135 0.135}
  {u_audit_log.u_even_bank.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 208.968 178.824 R180 {0.135 0.135 6 0.135}
  {u_audit_log.u_even_bank.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 157.311 217.56 R180 {0.135 0.135 6 0.135}
  {u_audit_log.u_odd_bank.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 283.348 156.216 R180 {0.135 0.135 6 0.135}
  {u_audit_log.u_odd_bank.g_macros.g_bank\[0\].g_column\[1\].g_tile.u_tile} 187.305 195.24 R180 {0.135 0.135 6 0.135}
  {u_audit_log.u_odd_bank.g_macros.g_bank\[0\].g_column\[2\].g_tile.u_tile} 172.779 216.936 R180 {0.135 0.135 6 0.135}
  {u_ctrl_regs.u_seg_tables.g_tables.g_side\[0\].u_live.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 411.991 400.752 R0 {6 0.135 0.135 0.135}
  {u_ctrl_regs.u_seg_tables.g_tables.g_side\[0\].u_live.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 427.164 414.816 R0 {6 0.135 0.135 0.135}
  {u_ctrl_regs.u_seg_tables.g_tables.g_side\[1\].u_live.g_macros.g_bank\[0\].g_column\[0\].g_tile.u_tile} 481.774 425.52 R0 {6 0.135 0.135 0.135}
  {u_ctrl_regs.u_seg_tables.g_tables.g_side\[1\].u_live.g_macros.g_bank\[1\].g_column\[0\].g_tile.u_tile} 466.686 425.52 R0 {6 0.135 0.135 0.135}
}

# Soft blockages in the narrow gaps between macros
set gaps {
  {501.448 2.16 530.172 16.495}
  {501.448 16.495 530.172 32.99}
  {468.612 66.96 504.252 76.68}
  {2.052 342.36 18.252 352.08}
}

set block [ord::get_db_block]
set placed 0
foreach {name x y orient halo} $placements {
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    continue
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  set box [$inst getBBox]
  lassign [lmap side $halo {ord::microns_to_dbu $side}] left below right above
  set blockage [odb::dbBlockage_create $block [expr {[$box xMin] - $left}] \
    [expr {[$box yMin] - $below}] [expr {[$box xMax] + $right}] [expr {[$box yMax] + $above}] $inst]
  $blockage setSoft
  incr placed
}
if {$placed == [llength $placements] / 5} {
  foreach gap $gaps {
    lassign [lmap edge $gap {ord::microns_to_dbu $edge}] x_min y_min x_max y_max
    [odb::dbBlockage_create $block $x_min $y_min $x_max $y_max] setSoft
  }
}
puts "Macros placed from the kept arrangement: $placed"

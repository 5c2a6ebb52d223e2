// Checks that the model unpacks every bb_pkg struct field where the package puts it
module bb_model_layout_tb;
  import bb_pkg::*;

  import "DPI-C" function int bb_layout_row(input bit [$bits(bb_chan_row_t)-1:0] bits,
                                            output int values[256]);
  import "DPI-C" function int bb_layout_qr_req(input bit [$bits(bb_qr_req_t)-1:0] bits,
                                               output int values[256]);
  import "DPI-C" function int bb_layout_vec(input bit [$bits(bb_vec_t)-1:0] bits,
                                            output int values[256]);
  import "DPI-C" function int bb_layout_lane_req(input bit [$bits(bb_lane_req_t)-1:0] bits,
                                                 output int values[256]);
  import "DPI-C" function int bb_layout_lane_rsp(input bit [$bits(bb_lane_rsp_t)-1:0] bits,
                                                 output int values[256]);
  import "DPI-C" function int bb_layout_desc(input bit [$bits(bb_desc_t)-1:0] bits,
                                             output int values[256]);
  import "DPI-C" function int bb_layout_widths(output int values[256]);

  int values[256];
  localparam int unsigned RW = BB_R_W;
  localparam int unsigned QW = BB_QH_W;
  localparam int unsigned SW = BB_SAMPLE_W;
  int expected[$];
  int errors;
  int checked;

  task automatic compare(input string name, input int count);
    if (count != expected.size()) begin
      $error("%s: model gave %0d fields (-1 means repack differs), expected %0d", name, count,
             expected.size());
      errors++;
      return;
    end
    foreach (expected[n]) begin
      checked++;
      if (values[n] !== expected[n]) begin
        $error("%s field %0d: model %0d, package %0d", name, n, values[n], expected[n]);
        errors++;
      end
    end
  endtask

  function automatic void push_meta(bb_meta_t meta);
    expected.push_back(int'(meta.subcarrier));
    expected.push_back(int'(meta.symbol));
    expected.push_back(int'(meta.pkt_id));
    expected.push_back(int'(meta.last));
    expected.push_back(int'(meta.flags));
  endfunction

  function automatic void push_settings(bb_settings_t settings);
    expected.push_back(int'(settings.norm_linf));
    expected.push_back(int'(settings.llr_extrinsic));
    expected.push_back(int'(settings.llr_shift));
    expected.push_back(int'(settings.clip));
    expected.push_back(int'(settings.apriori_scale));
  endfunction

  function automatic logic [2047:0] noise();
    logic [2047:0] value;
    for (int w = 0; w < 64; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  initial begin
    bb_chan_row_t row;
    bb_qr_req_t qr_req;
    bb_vec_t vec;
    bb_lane_req_t lane_req;
    bb_lane_rsp_t lane_rsp;
    bb_desc_t desc;
    errors = 0;
    checked = 0;

    // struct widths
    expected.delete();
    expected.push_back($bits(bb_qr_req_t));
    expected.push_back($bits(bb_chan_row_t));
    expected.push_back($bits(bb_vec_t));
    expected.push_back($bits(bb_lane_req_t));
    expected.push_back($bits(bb_lane_rsp_t));
    expected.push_back($bits(bb_desc_t));
    expected.push_back($bits(bb_meta_t));
    expected.push_back($bits(bb_surv_rec_t));
    expected.push_back(BB_SLOTS);
    expected.push_back(BB_LEVEL_PRIOR_W);
    compare("widths", bb_layout_widths(values));

    for (int trial = 0; trial < 20; trial++) begin
      // channel row
      row = bb_chan_row_t'(noise());
      expected.delete();
      for (int k = 0; k < 4; k++) expected.push_back(int'($signed(row.r_diag[k])));
      for (int o = 0; o < 6; o++) begin
        expected.push_back(int'($signed(row.r_off[o][RW-1:0])));
        expected.push_back(int'($signed(row.r_off[o][2*RW-1:RW])));
      end
      for (int k = 0; k < 4; k++)
        for (int i = 0; i < BB_ANTENNAS; i++) begin
          expected.push_back(int'($signed(row.qh[k][i][QW-1:0])));
          expected.push_back(int'($signed(row.qh[k][i][2*QW-1:QW])));
        end
      for (int k = 0; k < 4; k++) expected.push_back(int'(row.perm[k]));
      for (int k = 0; k < 4; k++) expected.push_back(int'(row.mods[k]));
      for (int k = 0; k < 4; k++) expected.push_back(int'(row.zero_diag[k]));
      compare("chan_row", bb_layout_row(row, values));

      // QR request
      qr_req = bb_qr_req_t'(noise());
      expected.delete();
      expected.push_back(int'(qr_req.addr));
      expected.push_back(int'(qr_req.bank));
      expected.push_back(int'(qr_req.g));
      expected.push_back(int'(qr_req.g_exp));
      for (int j = 0; j < 4; j++) expected.push_back(int'(qr_req.mods[j]));
      expected.push_back(int'(qr_req.n_streams));
      expected.push_back(int'(qr_req.n_rx));
      for (int j = 0; j < 4; j++)
        for (int i = 0; i < BB_ANTENNAS; i++) begin
          expected.push_back(int'($signed(qr_req.h[j][i][SW-1:0])));
          expected.push_back(int'($signed(qr_req.h[j][i][2*SW-1:SW])));
        end
      expected.push_back(int'(qr_req.qr_mmse));
      compare("qr_req", bb_layout_qr_req(qr_req, values));

      // vector
      vec = bb_vec_t'(noise());
      expected.delete();
      expected.push_back(int'(vec.lane));
      expected.push_back(int'(vec.read_en));
      expected.push_back(int'(vec.bank));
      expected.push_back(int'(vec.g));
      expected.push_back(int'(vec.g_exp));
      expected.push_back(int'(vec.n_streams));
      push_settings(vec.settings);
      push_meta(vec.meta);
      for (int s = 0; s < BB_SLOTS; s++) expected.push_back(int'($signed(vec.prior[8*s+:8])));
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        expected.push_back(int'($signed(vec.y[i][SW-1:0])));
        expected.push_back(int'($signed(vec.y[i][2*SW-1:SW])));
      end
      compare("vec", bb_layout_vec(vec, values));

      // lane request
      lane_req = bb_lane_req_t'(noise());
      expected.delete();
      push_meta(lane_req.meta);
      push_settings(lane_req.settings);
      for (int s = 0; s < BB_SLOTS; s++) expected.push_back(int'($signed(lane_req.prior[8*s+:8])));
      for (int rho = 0; rho < 8; rho++)
        for (int i = 0; i < BB_BITS_AXIS; i++)
          expected.push_back(int'($signed(lane_req.level_prior[rho][8*i+:8])));
      expected.push_back(int'(lane_req.n_streams));
      for (int k = 0; k < 4; k++) expected.push_back(int'(lane_req.perm[k]));
      for (int k = 0; k < 4; k++) expected.push_back(int'(lane_req.zero_diag[k]));
      for (int k = 0; k < 4; k++) expected.push_back(int'(lane_req.mods[k]));
      for (int o = 0; o < 6; o++) begin
        expected.push_back(int'($signed(lane_req.r_off[o][RW-1:0])));
        expected.push_back(int'($signed(lane_req.r_off[o][2*RW-1:RW])));
      end
      for (int k = 0; k < 4; k++) expected.push_back(int'($signed(lane_req.r_diag[k])));
      for (int rho = 0; rho < 8; rho++) expected.push_back(int'($signed(lane_req.ytil[rho])));
      compare("lane_req", bb_layout_lane_req(lane_req, values));

      // lane response
      lane_rsp = bb_lane_rsp_t'(noise());
      expected.delete();
      push_meta(lane_rsp.meta);
      for (int s = 0; s < BB_SLOTS; s++) expected.push_back(int'($signed(lane_rsp.llr[8*s+:8])));
      compare("lane_rsp", bb_layout_lane_rsp(lane_rsp, values));

      // descriptor
      desc = bb_desc_t'(noise());
      expected.delete();
      expected.push_back(int'(desc.pkt_id));
      expected.push_back(int'(desc.n_sc));
      expected.push_back(int'(desc.n_sym));
      expected.push_back(int'(desc.n_streams));
      expected.push_back(int'(desc.n_rx));
      for (int j = 0; j < 4; j++) expected.push_back(int'(desc.mods[j]));
      expected.push_back(int'(desc.g));
      expected.push_back(int'(desc.g_exp));
      expected.push_back(int'(desc.deadline[31:0]));
      expected.push_back(int'(desc.deadline[63:32]));
      expected.push_back(int'(desc.qr_mmse));
      compare("desc", bb_layout_desc(desc, values));
    end

    if (errors != 0 || checked == 0) $error("layout: %0d mismatches in %0d fields", errors, checked);
    else $display("layout: PASS, %0d fields checked", checked);
    $finish;
  end
endmodule

// functional coverage of the model's decisions

covergroup et_cover with function sample (int kind);
  coverpoint kind {
    bins peak = {1};
    bins peak_noise_cut = {2};
    bins sat_at_start = {3};
    bins sat_after_start = {4};
    bins peak_near_sat = {5};
    bins masked = {6};
    bins peak_clamped = {7};
  }
endgroup

covergroup bad_cover with function sample (int offset);
  coverpoint offset {bins offset[] = {[-5 : 4]};}
endgroup

covergroup commit_cover with function sample (int offset);
  coverpoint offset {bins offset[] = {[-2 : 1]};}
endgroup

et_cover et_cg = new();
bad_cover bad_cg = new();
commit_cover commit_cg = new();
int et_seen[int];
int bad_seen[int];
int commit_seen[int];

function automatic void sample_coverage();
  while (model.cover_et.size() != 0) begin
    int kind = model.cover_et.pop_front();
    et_cg.sample(kind);
    et_seen[kind] = 1;
  end
  while (model.cover_bad.size() != 0) begin
    int offset = model.cover_bad.pop_front();
    bad_cg.sample(offset);
    bad_seen[offset] = 1;
  end
  while (model.cover_commit.size() != 0) begin
    int offset = model.cover_commit.pop_front();
    commit_cg.sample(offset);
    commit_seen[offset] = 1;
  end
endfunction

function automatic void coverage_summary();
  $display("coverage: et kinds %0d of 7, bad offsets %0d of 10, commit offsets %0d of 4",
           et_seen.size(), bad_seen.size(), commit_seen.size());
endfunction

// Reference leaky bucket, fed with the words the lane delivers while Active.
class tb_lane_bucket;

  int level;
  int good_count;
  int run;

  function new();
    clear();
  endfunction

  function void clear();
    level = 0;
    good_count = 0;
    run = 0;
  endfunction

  function void word(bit err, int inc, int leak);
    if (err) begin
      run++;
      if (run == 1 || run % 8 == 0) level += inc;
      if (level > 255) level = 255;
    end else begin
      run = 0;
      good_count++;
      if (good_count >= leak || leak <= 1) begin
        if (level > 0) level--;
        good_count = 0;
      end
    end
  endfunction

endclass

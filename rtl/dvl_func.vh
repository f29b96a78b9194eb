// age order, modulo 2**AGE_W
function age_younger;
  input [AGE_W-1:0] a;
  input [AGE_W-1:0] b;
  reg [AGE_W-1:0] diff;
  begin
    diff = a - b;
    age_younger = (diff != {AGE_W{1'b0}}) && !diff[AGE_W-1];
  end
endfunction

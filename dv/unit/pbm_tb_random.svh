// Seeded random numbers for unit testbenches

longint unsigned random_state;

function automatic longint unsigned hash_name(string name);
  longint unsigned hash = 64'hcbf29ce484222325;
  for (int i = 0; i < name.len(); i++) begin
    hash = (hash ^ longint'(name[i])) * 64'h100000001b3;
  end
  return hash;
endfunction

function automatic longint unsigned next_random();
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
endfunction


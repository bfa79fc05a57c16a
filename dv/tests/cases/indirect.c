volatile int sink;

__attribute__((noinline)) static int dispatch(int selector, int x)
{
  switch (selector) {
  case 0: return x + 1;
  case 1: return x * 5;
  case 2: return x ^ 0x55;
  case 3: return x - 7;
  case 4: return x << 2;
  case 5: return x >> 1;
  case 6: return ~x;
  case 7: return x & 0x3f0;
  case 8: return x | 9;
  case 9: return -x;
  default: return 0;
  }
}

__attribute__((noinline)) static int op_a(int x) { return x + 3; }
__attribute__((noinline)) static int op_b(int x) { return x * 7; }
__attribute__((noinline)) static int op_c(int x) { return x ^ 0xa5; }
__attribute__((noinline)) static int op_d(int x) { return x >> 2; }

static int (*const handlers[4])(int) = {op_a, op_b, op_c, op_d};

__attribute__((noinline)) static int interpret(const unsigned char *program, int length)
{
  static void *const labels[4] = {&&inc, &&dbl, &&neg, &&done};
  int acc = 1;
  int pc = 0;

  goto *labels[program[pc++] & 3];
inc:
  acc += 1;
  goto *labels[pc < length ? program[pc++] & 3 : 3];
dbl:
  acc *= 2;
  goto *labels[pc < length ? program[pc++] & 3 : 3];
neg:
  acc = -acc;
  goto *labels[pc < length ? program[pc++] & 3 : 3];
done:
  return acc;
}

static const unsigned char bytecode[] = {0, 1, 1, 0, 2, 1, 0, 0, 1, 2, 0, 1, 1, 1, 0, 2};

int main(void)
{
  unsigned state = 12345;
  int acc = 0;

  for (int i = 0; i < 300; i++) {
    state = state * 1664525u + 1013904223u;
    acc = dispatch((state >> 24) % 11, acc);
    acc = handlers[(state >> 20) & 3](acc);
  }
  sink = acc;
  for (int i = 0; i < 20; i++)
    acc += interpret(bytecode, (int)sizeof(bytecode) - (i & 7));
  sink = acc;
  return 0;
}
